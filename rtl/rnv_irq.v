// Interrupt unit
`include "rnv_defs.vh"

module rnv_irq (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         ctl_clear,
    input  wire                         msix_enable,
    input  wire                         msix_function_mask,
    input  wire [                  7:0] cfg_coal_thr,
    input  wire [                  7:0] cfg_coal_time,
    input  wire [                 15:0] cfg_tick_div,
    input  wire [     `RNV_NUM_VEC-1:0] cfg_coal_disable,
    input  wire                         irq_evt_valid,
    input  wire [       `RNV_VEC_W-1:0] irq_evt_vector,
    input  wire                         msix_req_valid,
    output wire                         msix_req_ready,
    input  wire                         msix_req_write,
    input  wire [  `RNV_MSIX_IDX_W-1:0] msix_req_index,
    input  wire [  `RNV_REG_DATA_W-1:0] msix_req_wdata,
    input  wire [`RNV_REG_DATA_W/8-1:0] msix_req_wstrb,
    output wire                         msix_rsp_valid,
    output wire [  `RNV_REG_DATA_W-1:0] msix_rsp_rdata,
    output wire                         msg_aw_valid,
    input  wire                         msg_aw_ready,
    output wire [      `RNV_ADDR_W-1:0] msg_aw_addr,
    output wire                         msg_w_valid,
    input  wire                         msg_w_ready,
    output wire [      `RNV_DATA_W-1:0] msg_w_data,
    output wire [      `RNV_STRB_W-1:0] msg_w_strb
);

    localparam NUM_VEC = `RNV_NUM_VEC;
    localparam NUM_COAL = NUM_VEC - 1;
    localparam VEC_W = `RNV_VEC_W;
    localparam CNT_W = 8;
    localparam TICK_W = 16;
    localparam DATA_W = `RNV_REG_DATA_W;
    localparam BYTES = DATA_W / 8;
    localparam IDX_W = `RNV_MSIX_IDX_W;
    localparam TABLE_DEPTH = 256;
    localparam TABLE_ADDR_W = 8;
    localparam LANES = `RNV_DATA_W / DATA_W;
    localparam LANE_W = 3;

    // Window indices and table dwords
    localparam [IDX_W-1:0] PBA_LOW = 11'h400;
    localparam [IDX_W-4:0] VEC_LIMIT = NUM_VEC;
    localparam [IDX_W-1:0] PBA_HIGH = 11'h401;
    localparam [1:0] DW_ADDR_LOW = 2'd0;
    localparam [1:0] DW_ADDR_HIGH = 2'd1;
    localparam [1:0] DW_DATA = 2'd2;
    localparam [1:0] DW_CONTROL = 2'd3;

    // Message engine states
    localparam [2:0] MSG_IDLE = 3'd0;
    localparam [2:0] MSG_READ_LOW = 3'd1;
    localparam [2:0] MSG_READ_HIGH = 3'd2;
    localparam [2:0] MSG_READ_DATA = 3'd3;
    localparam [2:0] MSG_CHECK = 3'd4;
    localparam [2:0] MSG_SEND = 3'd5;

    // Host access states
    localparam [2:0] HOST_IDLE = 3'd0;
    localparam [2:0] HOST_DECODE = 3'd1;
    localparam [2:0] HOST_READ = 3'd2;
    localparam [2:0] HOST_CAPTURE = 3'd3;
    localparam [2:0] HOST_WRITE = 3'd4;

    // Tick prescaler
    reg     [        TICK_W-1:0] tick_count_reg;
    reg                          tick_reg;

    // Coalescing counters of vectors 1 to 32
    reg     [NUM_COAL*CNT_W-1:0] count_reg;
    reg     [NUM_COAL*CNT_W-1:0] age_reg;
    reg     [       NUM_VEC-1:0] fire;

    // Vector state
    reg     [       NUM_VEC-1:0] pending_reg;
    reg     [       NUM_VEC-1:0] mask_reg;
    wire    [       NUM_VEC-1:0] eligible;
    wire    [    (1<<VEC_W)-1:0] eligible_padded;
    wire    [    (1<<VEC_W)-1:0] mask_padded;
    wire    [       NUM_VEC-1:0] sent;

    // Round-robin pick
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine keeps the index form of the grant
    wire    [       NUM_VEC-1:0] pick_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [         VEC_W-1:0] pick_vector;
    wire                         pick_valid;
    wire                         pick;

    // Message engine
    reg     [               2:0] msg_state_reg;
    reg     [         VEC_W-1:0] msg_vector_reg;
    reg     [        DATA_W-3:0] msg_addr_low_reg;
    reg     [        DATA_W-1:0] msg_addr_high_reg;
    reg     [        DATA_W-1:0] msg_data_reg;
    reg                          msg_aw_pend_reg;
    reg                          msg_w_pend_reg;
    wire                         msg_aw_fire;
    wire                         msg_w_fire;
    wire                         msg_port;
    reg     [               1:0] msg_dword;
    wire    [        LANE_W-1:0] msg_lane;

    // Host access engine
    reg                          host_live_reg;
    reg     [               2:0] host_state_reg;
    reg                          host_write_reg;
    reg     [         IDX_W-1:0] host_index_reg;
    reg     [        DATA_W-1:0] host_wdata_reg;
    reg     [         BYTES-1:0] host_wstrb_reg;
    reg                          rsp_valid_reg;
    reg     [        DATA_W-1:0] rsp_rdata_reg;
    wire                         host_accept;
    wire                         host_table;
    wire                         host_in_range;
    wire                         host_control;
    wire                         host_ram;
    wire    [         VEC_W-1:0] host_vector;
    wire                         host_port;
    reg     [        DATA_W-1:0] host_direct_rdata;
    reg     [        DATA_W-1:0] host_merged;

    // Table RAM port
    wire                         ram_ce;
    wire                         ram_we;
    wire    [  TABLE_ADDR_W-1:0] ram_addr;
    wire    [        DATA_W-1:0] ram_rdata;

    integer                      v;
    integer                      j;
    integer                      b;

    // Count prescaler ticks
    // The compare is >= so that lowering the divider never waits for a wrap.
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            tick_count_reg <= {TICK_W{1'b0}};
            tick_reg       <= 1'b0;
        end else if (tick_count_reg >= cfg_tick_div) begin
            tick_count_reg <= {TICK_W{1'b0}};
            tick_reg       <= 1'b1;
        end else begin
            tick_count_reg <= tick_count_reg + 1'b1;
            tick_reg       <= 1'b0;
        end
    end

    // Decide which vectors fire
    // A tick ages only completions counted before this cycle. The age compare uses
    // nine bits so that a lowered time fires at once instead of wrapping.
    always @(*) begin
        fire    = {NUM_VEC{1'b0}};
        fire[0] = irq_evt_valid && (irq_evt_vector == {VEC_W{1'b0}});
        for (v = 1; v < NUM_VEC; v = v + 1) begin
            fire[v] = (irq_evt_valid && (irq_evt_vector == v[VEC_W-1:0]) &&
                       (cfg_coal_disable[v] || (cfg_coal_time == 8'd0) ||
                        (count_reg[(v-1)*CNT_W +: CNT_W] >= cfg_coal_thr))) ||
                      (tick_reg && (count_reg[(v-1)*CNT_W +: CNT_W] != {CNT_W{1'b0}}) &&
                       ({1'b0, age_reg[(v-1)*CNT_W +: CNT_W]} + 9'd1 >= {1'b0, cfg_coal_time}));
        end
    end

    // Update the coalescing counters
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            count_reg <= {(NUM_COAL * CNT_W) {1'b0}};
            age_reg   <= {(NUM_COAL * CNT_W) {1'b0}};
        end else begin
            for (j = 1; j < NUM_VEC; j = j + 1) begin
                if (fire[j]) begin
                    count_reg[(j-1)*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
                    age_reg[(j-1)*CNT_W+:CNT_W]   <= {CNT_W{1'b0}};
                end else begin
                    if (irq_evt_valid && (irq_evt_vector == j[VEC_W-1:0])) begin
                        count_reg[(j-1)*CNT_W+:CNT_W] <= count_reg[(j-1)*CNT_W+:CNT_W] + 1'b1;
                    end
                    if (tick_reg && (count_reg[(j-1)*CNT_W+:CNT_W] != {CNT_W{1'b0}})) begin
                        age_reg[(j-1)*CNT_W+:CNT_W] <= age_reg[(j-1)*CNT_W+:CNT_W] + 1'b1;
                    end
                end
            end
        end
    end

    // Set and clear pending bits
    // A message accepted in the same cycle as a new fire clears the bit, because the
    // entry behind that fire was accepted before the message.
    assign sent = msg_aw_fire ? ({{(NUM_VEC - 1) {1'b0}}, 1'b1} << msg_vector_reg) :
                                {NUM_VEC{1'b0}};

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            pending_reg <= {NUM_VEC{1'b0}};
        end else begin
            pending_reg <= (pending_reg | fire) & ~sent;
        end
    end

    // Pick a vector to send
    assign eligible = pending_reg & ~mask_reg & {NUM_VEC{msix_enable && !msix_function_mask}};

    // Pad to the index range so that no read can fall past vector 32
    assign eligible_padded = {{((1 << VEC_W) - NUM_VEC) {1'b0}}, eligible};
    assign mask_padded = {{((1 << VEC_W) - NUM_VEC) {1'b0}}, mask_reg};
    assign pick     = (msg_state_reg == MSG_IDLE) && pick_valid;

    rnv_rr_arb #(
        .N    (NUM_VEC),
        .IDX_W(VEC_W)
    ) u_pick (
        .clk        (clk),
        .rst        (rst || ctl_clear),
        .req        (eligible),
        .advance    (pick),
        .grant      (pick_grant),
        .grant_idx  (pick_vector),
        .grant_valid(pick_valid)
    );

    // Read the entry and send the message
    // Eligibility is checked again once the three dwords are read, so a mask or
    // disable that arrived during the reads stops the message.
    assign msg_aw_fire = msg_aw_valid && msg_aw_ready;
    assign msg_w_fire  = msg_w_valid && msg_w_ready;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            msg_state_reg   <= MSG_IDLE;
            msg_aw_pend_reg <= 1'b0;
            msg_w_pend_reg  <= 1'b0;
        end else begin
            case (msg_state_reg)
                MSG_IDLE: begin
                    if (pick) begin
                        msg_state_reg <= MSG_READ_LOW;
                    end
                end
                MSG_READ_LOW: begin
                    msg_state_reg <= MSG_READ_HIGH;
                end
                MSG_READ_HIGH: begin
                    msg_state_reg <= MSG_READ_DATA;
                end
                MSG_READ_DATA: begin
                    msg_state_reg <= MSG_CHECK;
                end
                MSG_CHECK: begin
                    if (eligible_padded[msg_vector_reg]) begin
                        msg_state_reg   <= MSG_SEND;
                        msg_aw_pend_reg <= 1'b1;
                        msg_w_pend_reg  <= 1'b1;
                    end else begin
                        msg_state_reg <= MSG_IDLE;
                    end
                end
                MSG_SEND: begin
                    msg_aw_pend_reg <= msg_aw_pend_reg && !msg_aw_fire;
                    msg_w_pend_reg  <= msg_w_pend_reg && !msg_w_fire;
                    if ((!msg_aw_pend_reg || msg_aw_fire) && (!msg_w_pend_reg || msg_w_fire)) begin
                        msg_state_reg <= MSG_IDLE;
                    end
                end
                default: begin
                    msg_state_reg <= MSG_IDLE;
                end
            endcase
        end
    end

    // Capture the vector and the table dwords
    always @(posedge clk) begin
        if (pick) begin
            msg_vector_reg <= pick_vector;
        end
        if (msg_state_reg == MSG_READ_HIGH) begin
            msg_addr_low_reg <= ram_rdata[DATA_W-1:2];
        end
        if (msg_state_reg == MSG_READ_DATA) begin
            msg_addr_high_reg <= ram_rdata;
        end
        if (msg_state_reg == MSG_CHECK) begin
            msg_data_reg <= ram_rdata;
        end
    end

    always @(*) begin
        case (msg_state_reg)
            MSG_READ_HIGH: msg_dword = DW_ADDR_HIGH;
            MSG_READ_DATA: msg_dword = DW_DATA;
            default:       msg_dword = DW_ADDR_LOW;
        endcase
    end

    assign msg_port = (msg_state_reg == MSG_READ_LOW) || (msg_state_reg == MSG_READ_HIGH) ||
                      (msg_state_reg == MSG_READ_DATA);

    // Drive the message beat
    assign msg_aw_valid = msg_aw_pend_reg;
    assign msg_w_valid = msg_w_pend_reg;
    assign msg_aw_addr = {msg_addr_high_reg, msg_addr_low_reg, 2'b00};
    assign msg_lane = msg_addr_low_reg[LANE_W-1:0];

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            assign msg_w_data[lane*DATA_W +: DATA_W] = (msg_lane == lane) ? msg_data_reg :
                                                                            {DATA_W{1'b0}};
            assign msg_w_strb[lane*BYTES +: BYTES]   = (msg_lane == lane) ? {BYTES{1'b1}} :
                                                                            {BYTES{1'b0}};
        end
    endgenerate

    // Accept one host access at a time
    always @(posedge clk) begin
        host_live_reg <= !rst;
    end

    assign msix_req_ready = host_live_reg && (host_state_reg == HOST_IDLE);
    assign host_accept = msix_req_valid && msix_req_ready;

    // Classify the host access
    assign host_table = !host_index_reg[IDX_W-1];
    assign host_in_range = host_table && (host_index_reg[IDX_W-2:2] < VEC_LIMIT);
    assign host_control = host_index_reg[1:0] == DW_CONTROL;
    assign host_vector = host_index_reg[VEC_W+1:2];
    assign host_ram      = host_in_range && !host_control &&
                           (!host_write_reg || (host_wstrb_reg != {BYTES{1'b0}}));

    always @(*) begin
        host_direct_rdata = {DATA_W{1'b0}};
        if (host_in_range && host_control) begin
            host_direct_rdata[0] = mask_padded[host_vector];
        end else if (host_index_reg == PBA_LOW) begin
            host_direct_rdata = pending_reg[DATA_W-1:0];
        end else if (host_index_reg == PBA_HIGH) begin
            host_direct_rdata[NUM_VEC-DATA_W-1:0] = pending_reg[NUM_VEC-1:DATA_W];
        end
    end

    // Merge a partial write into the stored dword
    always @(*) begin
        for (b = 0; b < BYTES; b = b + 1) begin
            host_merged[b*8+:8] = host_wstrb_reg[b] ? host_wdata_reg[b*8+:8] : ram_rdata[b*8+:8];
        end
    end

    // Run the host access
    // Message reads own the port for three cycles, so a host access waits at most
    // that long and neither side is lost.
    assign host_port = ((host_state_reg == HOST_READ) || (host_state_reg == HOST_WRITE)) &&
                       !msg_port;

    always @(posedge clk) begin
        if (rst) begin
            host_state_reg <= HOST_IDLE;
            rsp_valid_reg  <= 1'b0;
        end else begin
            rsp_valid_reg <= 1'b0;
            case (host_state_reg)
                HOST_IDLE: begin
                    if (host_accept) begin
                        host_state_reg <= HOST_DECODE;
                    end
                end
                HOST_DECODE: begin
                    if (!host_ram) begin
                        rsp_valid_reg  <= 1'b1;
                        host_state_reg <= HOST_IDLE;
                    end else if (host_write_reg && (host_wstrb_reg == {BYTES{1'b1}})) begin
                        host_state_reg <= HOST_WRITE;
                    end else begin
                        host_state_reg <= HOST_READ;
                    end
                end
                HOST_READ: begin
                    if (host_port) begin
                        host_state_reg <= HOST_CAPTURE;
                    end
                end
                HOST_CAPTURE: begin
                    if (host_write_reg) begin
                        host_state_reg <= HOST_WRITE;
                    end else begin
                        rsp_valid_reg  <= 1'b1;
                        host_state_reg <= HOST_IDLE;
                    end
                end
                HOST_WRITE: begin
                    if (host_port) begin
                        rsp_valid_reg  <= 1'b1;
                        host_state_reg <= HOST_IDLE;
                    end
                end
                default: begin
                    host_state_reg <= HOST_IDLE;
                end
            endcase
        end
    end

    // Hold the request and build the response
    always @(posedge clk) begin
        if (host_accept) begin
            host_write_reg <= msix_req_write;
            host_index_reg <= msix_req_index;
            host_wdata_reg <= msix_req_wdata;
            host_wstrb_reg <= msix_req_wstrb;
        end else if ((host_state_reg == HOST_CAPTURE) && host_write_reg) begin
            host_wdata_reg <= host_merged;
        end
        if (host_state_reg == HOST_DECODE) begin
            rsp_rdata_reg <= host_write_reg ? {DATA_W{1'b0}} : host_direct_rdata;
        end else if (host_state_reg == HOST_CAPTURE) begin
            rsp_rdata_reg <= ram_rdata;
        end else if (host_state_reg == HOST_WRITE) begin
            rsp_rdata_reg <= {DATA_W{1'b0}};
        end
    end

    assign msix_rsp_valid = rsp_valid_reg;
    assign msix_rsp_rdata = rsp_rdata_reg;

    // Write vector mask bits
    // The mask lives only in flops, so control dword writes never reach the RAM.
    always @(posedge clk) begin
        if (rst) begin
            mask_reg <= {NUM_VEC{1'b1}};
        end else if ((host_state_reg == HOST_DECODE) && host_write_reg && host_in_range &&
                     host_control && host_wstrb_reg[0]) begin
            mask_reg[host_vector] <= host_wdata_reg[0];
        end
    end

    // Share the table port
    assign ram_ce   = msg_port || host_port;
    assign ram_we   = host_port && (host_state_reg == HOST_WRITE);
    assign ram_addr = msg_port ? {msg_vector_reg, msg_dword} : host_index_reg[TABLE_ADDR_W-1:0];

    rnv_ram_sp #(
        .DEPTH (TABLE_DEPTH),
        .WIDTH (DATA_W),
        .ADDR_W(TABLE_ADDR_W)
    ) u_table (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(host_wdata_reg),
        .rdata(ram_rdata)
    );

endmodule
