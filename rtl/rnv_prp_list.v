// PRP list holder, fetch and slot pool
`include "rnv_defs.vh"

module rnv_prp_list (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 clear,
    input  wire                                 live,
    input  wire                                 ctl_stop,
    input  wire                                 start_valid,
    input  wire [               `RNV_TAG_W-1:0] start_tag,
    input  wire [               `RNV_LEN_W-1:0] start_len,
    input  wire                                 start_write,
    input  wire                                 start_short,
    input  wire [                          5:0] start_entries,
    input  wire [              `RNV_ADDR_W-4:0] start_qword,
    input  wire [                          2:0] start_unit_offset,
    output wire                                 idle,
    output wire                                 ready_valid,
    input  wire                                 ready_take,
    output wire                                 fail_valid,
    input  wire                                 fail_take,
    output wire [               `RNV_TAG_W-1:0] hold_tag,
    output wire [               `RNV_LEN_W-1:0] hold_len,
    output wire [                          2:0] hold_unit_offset,
    output wire                                 hold_write,
    output wire [              `RNV_SLOT_W-1:0] hold_slot,
    output wire                                 hold_slot_valid,
    output wire [            `RNV_STATUS_W-1:0] hold_status,
    output wire                                 list_ar_valid,
    input  wire                                 list_ar_ready,
    output wire [              `RNV_ADDR_W-1:0] list_ar_addr,
    output wire [           `RNV_AXI_LEN_W-1:0] list_ar_len,
    input  wire                                 list_r_valid,
    output wire                                 list_r_ready,
    input  wire [              `RNV_DATA_W-1:0] list_r_data,
    input  wire [                          1:0] list_r_resp,
    output wire                                 pool_wr_req,
    input  wire                                 pool_wr_gnt,
    output wire [              `RNV_SLOT_W+4:0] pool_wr_addr,
    output wire [                         63:0] pool_wr_data,
    output wire                                 lane_req,
    output wire [                 `RNV_TAG_W:0] lane_addr,
    output wire [              `RNV_LANE_W-1:0] lane_idx,
    output wire [                         63:0] lane_data,
    input  wire                                 lane_gnt,
    input  wire                                 lane_rsp,
    input  wire                                 tag_free_valid,
    input  wire [               `RNV_TAG_W-1:0] tag_free_tag,
    output wire                                 slot_free,
    output wire                                 write_slot_ok,
    output wire [           `RNV_NUM_SLOTS-1:0] slot_busy,
    output wire [           `RNV_NUM_SLOTS-1:0] slot_write,
    output wire [`RNV_NUM_SLOTS*`RNV_TAG_W-1:0] slot_owner_flat,
    output wire                                 slot_alloc,
    output wire [              `RNV_SLOT_W-1:0] slot_alloc_idx,
    output wire [                          4:0] beats_out,
    output wire                                 stage_busy
);

    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_SLOT = 3'd1;
    localparam [2:0] ST_PLAN = 3'd2;
    localparam [2:0] ST_RUN = 3'd3;
    localparam [2:0] ST_DRAIN = 3'd4;
    localparam [2:0] ST_LANE = 3'd5;
    localparam [2:0] ST_FAIL = 3'd6;
    localparam [2:0] ST_READY = 3'd7;

    localparam QWORD_W = `RNV_ADDR_W - 3;
    localparam BEAT_W = `RNV_ADDR_W - 5;
    localparam MAX_BURST = 4'd8;
    localparam SHORT_LANES = 3;
    localparam [`RNV_STATUS_W-1:0] STATUS_OFFSET = `RNV_ST_PRP_OFFSET | (15'd1 << `RNV_ST_DNR_BIT);
    localparam [`RNV_SLOT_W:0] WRITE_SLOTS = `RNV_WRITE_SLOTS;

    integer                      i;

    reg     [               2:0] state_reg;
    reg     [    `RNV_TAG_W-1:0] tag_reg;
    reg     [    `RNV_LEN_W-1:0] len_reg;
    reg     [               2:0] unit_offset_reg;
    reg                          write_reg;
    reg                          short_reg;
    reg     [   `RNV_SLOT_W-1:0] slot_reg;
    reg     [               5:0] rem_reg;
    reg     [       QWORD_W-1:0] seg_qword_reg;
    reg     [               1:0] seg_first_lane_reg;
    reg     [               1:0] seg_last_lane_reg;
    reg     [               3:0] seg_beats_reg;
    reg                          seg_ptr_reg;
    reg                          ar_valid_reg;
    reg     [        BEAT_W-1:0] ar_beat_reg;
    reg     [               3:0] ar_left_reg;
    reg     [               4:0] beats_out_reg;
    reg     [               3:0] r_beat_reg;
    reg                          stg_valid_reg;
    reg     [   `RNV_DATA_W-1:0] stg_data_reg;
    reg     [               1:0] stg_lane_reg;
    reg     [               1:0] stg_hi_reg;
    reg                          stg_ptr_reg;
    reg                          stg_end_reg;
    reg     [               4:0] entry_reg;
    reg     [ `RNV_STATUS_W-1:0] status_reg;
    reg                          lane_valid_reg;
    reg                          lane_wait_reg;
    reg     [   `RNV_LANE_W-1:0] lane_idx_reg;
    reg     [`RNV_NUM_SLOTS-1:0] slot_busy_reg;
    reg     [`RNV_NUM_SLOTS-1:0] slot_busy_next;
    reg                          slot_free_reg;
    reg     [`RNV_NUM_SLOTS-1:0] slot_write_reg;
    reg     [`RNV_NUM_SLOTS-1:0] slot_write_next;
    reg                          write_ok_reg;
    reg     [    `RNV_TAG_W-1:0] owner_reg                  [0:`RNV_NUM_SLOTS-1];

    // Lowest free slot
    reg     [   `RNV_SLOT_W-1:0] free_idx;
    wire                         free_any = ~&slot_busy_reg;
    always @(*) begin
        free_idx = {`RNV_SLOT_W{1'b0}};
        for (i = `RNV_NUM_SLOTS - 1; i >= 0; i = i - 1) begin
            if (!slot_busy_reg[i]) begin
                free_idx = i[`RNV_SLOT_W-1:0];
            end
        end
    end

    // Count the slots held by Writes
    reg [`RNV_SLOT_W:0] write_count;
    reg [`RNV_SLOT_W:0] write_count_next;
    always @(*) begin
        write_count      = {(`RNV_SLOT_W + 1) {1'b0}};
        write_count_next = {(`RNV_SLOT_W + 1) {1'b0}};
        for (i = 0; i < `RNV_NUM_SLOTS; i = i + 1) begin
            write_count      = write_count + {{`RNV_SLOT_W{1'b0}}, slot_busy_reg[i] && slot_write_reg[i]};
            write_count_next = write_count_next + {{`RNV_SLOT_W{1'b0}}, slot_busy_next[i] && slot_write_next[i]};
        end
    end

    wire write_room = (write_count < WRITE_SLOTS);
    wire alloc = (state_reg == ST_SLOT) && free_any && (!write_reg || write_room);

    // Plan the entries of one list page
    wire [8:0] page_qword = seg_qword_reg[8:0];
    wire [9:0] slots_left = 10'd512 - {1'b0, page_qword};
    wire plan_ptr = ({4'd0, rem_reg} > slots_left);
    wire [5:0] plan_count = plan_ptr ? slots_left[5:0] : rem_reg;
    wire [5:0] plan_last = page_qword[5:0] + plan_count - 6'd1;
    wire [3:0] plan_beats = plan_last[5:2] - page_qword[5:2] + 4'd1;
    wire [5:0] plan_data = plan_ptr ? plan_count - 6'd1 : plan_count;

    // Address requests
    wire [3:0] ar_burst = (ar_left_reg > MAX_BURST) ? MAX_BURST : ar_left_reg;
    wire ar_take = ar_valid_reg && list_ar_ready;
    wire raise_ar = (state_reg == ST_RUN) && !ar_valid_reg && (ar_left_reg != 4'd0) && !ctl_stop;

    // Staged beat of a long list, one entry a cycle
    reg [63:0] lane_entry;
    always @(*) begin
        case (stg_lane_reg)
            2'd0:    lane_entry = stg_data_reg[63:0];
            2'd1:    lane_entry = stg_data_reg[127:64];
            2'd2:    lane_entry = stg_data_reg[191:128];
            default: lane_entry = stg_data_reg[255:192];
        endcase
    end

    wire lane_last = (stg_lane_reg == stg_hi_reg);
    wire lane_ptr = stg_ptr_reg && lane_last;
    wire lane_bad = (lane_entry[11:0] != 12'd0);
    wire lane_step = stg_valid_reg && (lane_ptr || pool_wr_gnt);
    wire stg_finish = lane_step && lane_last;
    wire seg_over = stg_finish && stg_end_reg;
    wire lane_fail = lane_step && lane_bad;

    wire running = (state_reg == ST_RUN);
    wire r_take = list_r_valid && list_r_ready;
    wire beat_first = (r_beat_reg == 4'd0);
    wire beat_last = (r_beat_reg == seg_beats_reg - 4'd1);
    wire beat_ok = (list_r_resp == `RNV_RESP_OKAY);
    wire beat_fail = running && r_take && !beat_ok;
    wire beat_load = running && !short_reg && r_take && beat_ok && !lane_fail;

    // Lanes of the arriving beat, for a short list taken whole
    wire [1:0] beat_lo = beat_first ? seg_first_lane_reg : 2'd0;
    wire [1:0] beat_hi = beat_last ? seg_last_lane_reg : 2'd3;
    wire beat_has_ptr = beat_last && seg_ptr_reg;
    wire [2:0] beat_end = {1'b0, beat_hi} + 3'd1 - {2'd0, beat_has_ptr};
    reg [3:0] beat_used;
    reg [3:0] beat_bad;
    always @(*) begin
        for (i = 0; i < 4; i = i + 1) begin
            beat_used[i] = (i[1:0] >= beat_lo) && (i[1:0] <= beat_hi);
            beat_bad[i]  = (list_r_data[64*i+:12] != 12'd0);
        end
    end

    wire short_bad = |(beat_used & beat_bad);
    wire short_take = running && short_reg && r_take && beat_ok;
    wire short_fail = short_take && short_bad;
    wire short_load = short_take && !short_bad;
    wire [2:0] short_count = beat_end - {1'b0, beat_lo};
    wire [QWORD_W-1:0] short_ptr_qword = list_r_data[{beat_hi, 6'd3}+:QWORD_W];

    // Entry k of a short list goes to staging lane k
    reg [SHORT_LANES-1:0] short_put;
    reg [1:0] short_src[0:SHORT_LANES-1];
    always @(*) begin
        for (i = 0; i < SHORT_LANES; i = i + 1) begin
            short_src[i] = beat_lo + (i[1:0] - entry_reg[1:0]);
            short_put[i] = (i[2:0] >= entry_reg[2:0]) && ({1'b0, beat_lo} + (i[2:0] - entry_reg[2:0]) < beat_end);
        end
    end

    // Lane writes of a short list, one at a time
    wire [1:0] lane_count = entry_reg[1:0];
    wire raise_lane = (state_reg == ST_LANE) && !lane_valid_reg && !lane_wait_reg;
    wire lane_over = lane_rsp && (lane_idx_reg == lane_count - 2'd1);

    wire drained = (state_reg == ST_DRAIN) && (beats_out_reg == 5'd0) && !ar_valid_reg;

    assign idle = (state_reg == ST_IDLE);
    assign ready_valid = (state_reg == ST_READY);
    assign fail_valid = (state_reg == ST_FAIL);
    assign hold_tag = tag_reg;
    assign hold_len = len_reg;
    assign hold_unit_offset = unit_offset_reg;
    assign hold_write = write_reg;
    assign hold_slot = slot_reg;
    assign hold_slot_valid = !short_reg;
    assign hold_status = status_reg;
    assign list_ar_valid = ar_valid_reg;
    assign list_ar_addr = {ar_beat_reg, 5'd0};
    assign list_ar_len = {{(`RNV_AXI_LEN_W - 4) {1'b0}}, ar_burst - 4'd1};
    assign list_r_ready    = live && ((state_reg == ST_DRAIN) || (running && (short_reg || !stg_valid_reg || stg_finish)));
    assign pool_wr_req = stg_valid_reg && !lane_ptr;
    assign pool_wr_addr = {slot_reg, entry_reg};
    assign pool_wr_data = lane_entry;
    assign lane_req = lane_valid_reg;
    assign lane_addr = {tag_reg, lane_idx_reg == 2'd0};
    assign lane_idx = lane_idx_reg;
    assign lane_data = stg_data_reg[{lane_idx_reg, 6'd0}+:64];
    assign slot_free = slot_free_reg;
    assign write_slot_ok = write_ok_reg;
    assign slot_busy = slot_busy_reg;
    assign slot_write = slot_write_reg;
    assign slot_alloc = alloc;
    assign slot_alloc_idx = free_idx;
    assign beats_out = beats_out_reg;
    assign stage_busy = stg_valid_reg;

    genvar g;
    generate
        for (g = 0; g < `RNV_NUM_SLOTS; g = g + 1) begin : g_owner
            assign slot_owner_flat[g*`RNV_TAG_W+:`RNV_TAG_W] = owner_reg[g];
        end
    endgenerate

    // Walk the list
    always @(posedge clk) begin
        if (rst || clear) begin
            state_reg      <= ST_IDLE;
            ar_valid_reg   <= 1'b0;
            ar_left_reg    <= 4'd0;
            beats_out_reg  <= 5'd0;
            r_beat_reg     <= 4'd0;
            stg_valid_reg  <= 1'b0;
            lane_valid_reg <= 1'b0;
            lane_wait_reg  <= 1'b0;
        end else begin
            case (state_reg)
                ST_IDLE: begin
                    if (start_valid) begin
                        state_reg <= start_short ? ST_PLAN : ST_SLOT;
                    end
                end
                ST_SLOT: begin
                    if (alloc) begin
                        state_reg <= ST_PLAN;
                    end
                end
                ST_PLAN: begin
                    ar_left_reg <= plan_beats;
                    r_beat_reg  <= 4'd0;
                    state_reg   <= ST_RUN;
                end
                ST_RUN: begin
                    if (lane_fail || beat_fail || short_fail) begin
                        stg_valid_reg <= 1'b0;
                        state_reg     <= ST_DRAIN;
                    end else if (short_load) begin
                        r_beat_reg <= beat_last ? 4'd0 : r_beat_reg + 4'd1;
                        if (beat_last) begin
                            state_reg <= seg_ptr_reg ? ST_PLAN : ST_LANE;
                        end
                    end else if (seg_over) begin
                        stg_valid_reg <= 1'b0;
                        state_reg     <= stg_ptr_reg ? ST_PLAN : ST_READY;
                    end else if (beat_load) begin
                        stg_valid_reg <= 1'b1;
                        r_beat_reg    <= beat_last ? 4'd0 : r_beat_reg + 4'd1;
                    end else if (stg_finish) begin
                        stg_valid_reg <= 1'b0;
                    end
                end
                ST_DRAIN: begin
                    if (drained) begin
                        state_reg <= ST_FAIL;
                    end
                end
                ST_LANE: begin
                    if (lane_over) begin
                        state_reg <= ST_READY;
                    end
                end
                ST_FAIL: begin
                    if (fail_take) begin
                        state_reg <= ST_IDLE;
                    end
                end
                default: begin
                    if (ready_take) begin
                        state_reg <= ST_IDLE;
                    end
                end
            endcase

            // Issue list reads
            if (raise_ar) begin
                ar_valid_reg <= 1'b1;
            end
            if (ar_take) begin
                ar_valid_reg <= 1'b0;
                ar_left_reg  <= ar_left_reg - ar_burst;
            end

            // Count beats in flight
            beats_out_reg <= beats_out_reg + (ar_take ? {1'b0, ar_burst} : 5'd0) - {4'd0, r_take};

            // Write the short list into the command store
            if (raise_lane) begin
                lane_valid_reg <= 1'b1;
            end
            if (lane_gnt) begin
                lane_valid_reg <= 1'b0;
                lane_wait_reg  <= 1'b1;
            end
            if (lane_rsp) begin
                lane_wait_reg <= 1'b0;
            end
        end
    end

    // Walk datapath
    always @(posedge clk) begin
        if (state_reg == ST_IDLE && start_valid) begin
            tag_reg         <= start_tag;
            len_reg         <= start_len;
            unit_offset_reg <= start_unit_offset;
            write_reg       <= start_write;
            short_reg       <= start_short;
            rem_reg         <= start_entries;
            seg_qword_reg   <= start_qword;
            entry_reg       <= 5'd0;
            lane_idx_reg    <= 2'd0;
        end
        if (alloc) begin
            slot_reg <= free_idx;
        end
        if (state_reg == ST_PLAN) begin
            rem_reg            <= rem_reg - plan_data;
            seg_first_lane_reg <= page_qword[1:0];
            seg_last_lane_reg  <= plan_last[1:0];
            seg_beats_reg      <= plan_beats;
            seg_ptr_reg        <= plan_ptr;
            ar_beat_reg        <= seg_qword_reg[QWORD_W-1:2];
        end
        // Step a whole burst, since only the last read of a page is shorter
        if (ar_take) begin
            ar_beat_reg[6:0] <= ar_beat_reg[6:0] + {3'd0, MAX_BURST};
        end
        if (beat_load) begin
            stg_data_reg <= list_r_data;
            stg_lane_reg <= beat_first ? seg_first_lane_reg : 2'd0;
            stg_hi_reg   <= beat_last ? seg_last_lane_reg : 2'd3;
            stg_ptr_reg  <= beat_last && seg_ptr_reg;
            stg_end_reg  <= beat_last;
        end else if (lane_step) begin
            stg_lane_reg <= stg_lane_reg + 2'd1;
        end
        if (lane_step && !lane_ptr) begin
            entry_reg <= entry_reg + 5'd1;
        end
        if (running && seg_over && stg_ptr_reg) begin
            seg_qword_reg <= lane_entry[`RNV_ADDR_W-1:3];
        end

        // Gather a short list entry by entry into the low staging lanes
        if (short_load) begin
            for (i = 0; i < SHORT_LANES; i = i + 1) begin
                if (short_put[i]) begin
                    stg_data_reg[64*i+:64] <= list_r_data[{short_src[i], 6'd0}+:64];
                end
            end
            entry_reg <= entry_reg + {2'd0, short_count};
            if (beat_has_ptr) begin
                seg_qword_reg <= short_ptr_qword;
            end
        end
        if (lane_rsp) begin
            lane_idx_reg <= lane_idx_reg + 2'd1;
        end

        if (running && (lane_fail || short_fail)) begin
            status_reg <= STATUS_OFFSET;
        end else if (beat_fail) begin
            status_reg <= `RNV_ST_DATA_XFER_ERR;
        end
    end

    // Own and free slots
    always @(*) begin
        slot_busy_next = slot_busy_reg;
        for (i = 0; i < `RNV_NUM_SLOTS; i = i + 1) begin
            if (tag_free_valid && slot_busy_reg[i] && (owner_reg[i] == tag_free_tag)) begin
                slot_busy_next[i] = 1'b0;
            end
            if (drained && !short_reg && (slot_reg == i[`RNV_SLOT_W-1:0])) begin
                slot_busy_next[i] = 1'b0;
            end
            if (alloc && (free_idx == i[`RNV_SLOT_W-1:0])) begin
                slot_busy_next[i] = 1'b1;
            end
        end
    end

    // Mark the slot of a Write. A free slot's bit is never counted, so no free clears it.
    always @(*) begin
        slot_write_next = slot_write_reg;
        if (alloc) begin
            slot_write_next[free_idx] = write_reg;
        end
    end

    always @(posedge clk) begin
        if (rst || clear) begin
            slot_busy_reg <= {`RNV_NUM_SLOTS{1'b0}};
            slot_free_reg <= 1'b1;
            write_ok_reg  <= 1'b1;
        end else begin
            slot_busy_reg <= slot_busy_next;
            slot_free_reg <= ~&slot_busy_next;
            write_ok_reg  <= ~&slot_busy_next && (write_count_next < WRITE_SLOTS);
        end
    end

    always @(posedge clk) begin
        slot_write_reg <= slot_write_next;
        if (alloc) begin
            owner_reg[free_idx] <= tag_reg;
        end
    end

endmodule
