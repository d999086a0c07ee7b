// FTL read packets and merge fills
`include "rnv_ftl_defs.vh"

module rnv_ftl_hdata_out (
    input  wire                            clk,
    input  wire                            rst,
    output wire                            m_axis_m2h_tvalid,
    input  wire                            m_axis_m2h_tready,
    output wire [   `RNV_FTL_DATA_W-1:0]   m_axis_m2h_tdata,
    output wire [    `RNV_FTL_TAG_W-1:0]   m_axis_m2h_tid,
    output wire [  `RNV_FTL_CHUNK_W-1:0]   m_axis_m2h_tuser,
    output wire                            m_axis_m2h_tlast,
    input  wire                            rout_req_valid,
    output wire                            rout_req_ready,
    input  wire [    `RNV_FTL_TAG_W-1:0]   rout_req_tag,
    input  wire [  `RNV_FTL_CHUNK_W-1:0]   rout_req_chunk,
    input  wire                            rout_req_zero,
    input  wire [   `RNV_FTL_SLOT_W-1:0]   rout_req_slot,
    input  wire                            rout_req_release,
    input  wire [   `RNV_FTL_SECT_W-1:0]   rout_req_first,
    input  wire [`RNV_FTL_SECT_CNT_W-1:0]  rout_req_count,
    output wire                            rout_done_valid,
    output wire [    `RNV_FTL_TAG_W-1:0]   rout_done_tag,
    input  wire                            merge_req_valid,
    output wire                            merge_req_ready,
    input  wire [   `RNV_FTL_SLOT_W-1:0]   merge_req_slot,
    input  wire                            merge_req_copy,
    input  wire [   `RNV_FTL_SLOT_W-1:0]   merge_req_source,
    input  wire [`RNV_FTL_SECTS_PER_UNIT-1:0] merge_req_sectors,
    output wire                            merge_done_valid,
    output wire                            rel_valid,
    output wire [   `RNV_FTL_SLOT_W-1:0]   rel_slot,
    output wire                            unpin_valid,
    output wire [   `RNV_FTL_SLOT_W-1:0]   unpin_slot,
    output wire                            hbr_req_valid,
    input  wire                            hbr_req_ready,
    output wire [   `RNV_FTL_SLOT_W-1:0]   hbr_req_slot,
    output wire [   `RNV_FTL_BEAT_W-1:0]   hbr_req_beat,
    input  wire                            hbr_rsp_valid,
    input  wire [   `RNV_FTL_DATA_W-1:0]   hbr_rsp_data,
    output wire                            write_valid,
    input  wire                            write_ready,
    output wire [   `RNV_FTL_SLOT_W-1:0]   write_slot,
    output wire [   `RNV_FTL_BEAT_W-1:0]   write_beat,
    output wire [   `RNV_FTL_DATA_W-1:0]   write_data,
    output wire                            out_busy
);

    localparam DATA_W = `RNV_FTL_DATA_W;
    localparam TAG_W = `RNV_FTL_TAG_W;
    localparam CHUNK_W = `RNV_FTL_CHUNK_W;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam BEAT_W = `RNV_FTL_BEAT_W;
    localparam SECT_W = `RNV_FTL_SECT_W;
    localparam SECTS = `RNV_FTL_SECTS_PER_UNIT;
    localparam SECT_CNT_W = `RNV_FTL_SECT_CNT_W;
    localparam LOW_W = 4;

    // Entry name: {tag, chunk} of a packet beat, {slot, beat} of a merge beat
    localparam NAME_W = TAG_W + CHUNK_W;
    localparam DEPTH = 4;
    localparam FILL_W = 3;
    localparam [FILL_W-1:0] FULL = DEPTH;
    localparam [FILL_W-1:0] FILL_ONE = {{(FILL_W - 1) {1'b0}}, 1'b1};

    // Action at a job's last read
    localparam [1:0] END_NONE = 2'd0;
    localparam [1:0] END_RELEASE = 2'd1;
    localparam [1:0] END_UNPIN = 2'd2;

    localparam [SECTS-1:0] SECT_ONE = {{(SECTS - 1) {1'b0}}, 1'b1};
    localparam [LOW_W-1:0] LOW_LAST = {LOW_W{1'b1}};

    reg                  live_reg;
    reg                  job_valid_reg;
    reg                  job_merge_reg;
    reg                  job_zero_reg;
    reg [     SECTS-1:0] job_mask_reg;
    reg [     LOW_W-1:0] job_low_reg;
    reg [    SLOT_W-1:0] job_source_reg;
    reg [    SLOT_W-1:0] job_dest_reg;
    reg [     TAG_W-1:0] job_tag_reg;
    reg [   CHUNK_W-1:0] job_chunk_reg;
    reg [           1:0] job_end_reg;
    reg                  turn_merge_reg;
    reg [    FILL_W-1:0] used_reg;

    // Two stages matching the buffer's read latency
    reg [           1:0] stage_valid_reg;
    reg [           1:0] stage_zero_reg;
    reg [           1:0] stage_merge_reg;
    reg [           1:0] stage_last_reg;
    reg [    NAME_W-1:0] stage_name_reg  [0:1];
    reg [           1:0] stage_end_reg   [0:1];
    reg [    SLOT_W-1:0] stage_slot_reg  [0:1];

    // Shift queue, entry 0 at the head
    reg [    FILL_W-1:0] fill_reg;
    reg [    DATA_W-1:0] queue_data_reg  [0:DEPTH-1];
    reg [     DEPTH-1:0] queue_merge_reg;
    reg [     DEPTH-1:0] queue_last_reg;
    reg [    NAME_W-1:0] queue_name_reg  [0:DEPTH-1];

    reg                  rel_valid_reg;
    reg                  unpin_valid_reg;
    reg [    SLOT_W-1:0] end_slot_reg;
    reg                  rout_done_reg;
    reg [     TAG_W-1:0] rout_done_tag_reg;
    reg                  merge_done_reg;

    wire open = live_reg && !rst;

    // Open the ports once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Take a job, packets and merges in turn
    wire take_merge = open && !job_valid_reg && merge_req_valid && (turn_merge_reg || !rout_req_valid);
    wire take_rout = open && !job_valid_reg && rout_req_valid && !take_merge;

    assign rout_req_ready = take_rout;
    assign merge_req_ready = take_merge;

    wire [SECTS-1:0] count_mask = (SECT_ONE << rout_req_count[SECT_CNT_W-1:0]) - SECT_ONE;
    wire [SECTS-1:0] rout_mask = (rout_req_count[SECT_CNT_W-1]) ? {SECTS{1'b1}} : (count_mask << rout_req_first);

    // Walk the sectors of the job, lowest first
    wire sector_found;
    wire [SECT_W-1:0] sector;

    rnv_find #(
        .N    (SECTS),
        .IDX_W(SECT_W)
    ) u_sector (
        .bits (job_mask_reg),
        .found(sector_found),
        .index(sector)
    );

    wire [SECTS-1:0] mask_left = job_mask_reg & ~(SECT_ONE << sector);
    wire room = (used_reg != FULL);
    wire issue_want = job_valid_reg && sector_found && room;
    wire issue = issue_want && (job_zero_reg || hbr_req_ready);
    wire sector_end = (job_low_reg == LOW_LAST);
    wire job_last = sector_end && (mask_left == {SECTS{1'b0}});
    wire [BEAT_W-1:0] issue_beat = {sector, job_low_reg};

    assign hbr_req_valid = issue_want && !job_zero_reg && !rst;
    assign hbr_req_slot = job_source_reg;
    assign hbr_req_beat = issue_beat;

    always @(posedge clk) begin
        if (rst) begin
            job_valid_reg  <= 1'b0;
            turn_merge_reg <= 1'b0;
            job_low_reg    <= {LOW_W{1'b0}};
        end else begin
            if (take_rout) begin
                job_valid_reg  <= 1'b1;
                turn_merge_reg <= 1'b1;
                job_low_reg    <= {LOW_W{1'b0}};
            end else if (take_merge) begin
                job_valid_reg  <= (merge_req_sectors != {SECTS{1'b0}});
                turn_merge_reg <= 1'b0;
                job_low_reg    <= {LOW_W{1'b0}};
            end else if (issue) begin
                job_low_reg <= job_low_reg + 1'b1;
                if (job_last) begin
                    job_valid_reg <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (take_rout) begin
            job_merge_reg  <= 1'b0;
            job_zero_reg   <= rout_req_zero;
            job_mask_reg   <= rout_mask;
            job_source_reg <= rout_req_slot;
            job_tag_reg    <= rout_req_tag;
            job_chunk_reg  <= rout_req_chunk;
            job_end_reg    <= rout_req_zero ? END_NONE : (rout_req_release ? END_RELEASE : END_UNPIN);
        end else if (take_merge) begin
            job_merge_reg  <= 1'b1;
            job_zero_reg   <= !merge_req_copy;
            job_mask_reg   <= merge_req_sectors;
            job_source_reg <= merge_req_source;
            job_dest_reg   <= merge_req_slot;
            job_end_reg    <= merge_req_copy ? END_UNPIN : END_NONE;
        end else if (issue && sector_end) begin
            job_mask_reg <= mask_left;
        end
    end

    // Carry each beat through the read latency
    wire [NAME_W-1:0] issue_name = job_merge_reg ?
                                   {{(NAME_W - SLOT_W - BEAT_W) {1'b0}}, job_dest_reg, issue_beat} :
                                   {job_tag_reg, job_chunk_reg};

    always @(posedge clk) begin
        if (rst) begin
            stage_valid_reg <= 2'b00;
        end else begin
            stage_valid_reg <= {stage_valid_reg[0], issue};
        end
        stage_zero_reg    <= {stage_zero_reg[0], job_zero_reg};
        stage_merge_reg   <= {stage_merge_reg[0], job_merge_reg};
        stage_last_reg    <= {stage_last_reg[0], job_last};
        stage_name_reg[0] <= issue_name;
        stage_name_reg[1] <= stage_name_reg[0];
        stage_end_reg[0]  <= job_end_reg;
        stage_end_reg[1]  <= stage_end_reg[0];
        stage_slot_reg[0] <= job_source_reg;
        stage_slot_reg[1] <= stage_slot_reg[0];
    end

    wire arrive = stage_valid_reg[1] && (stage_zero_reg[1] || hbr_rsp_valid);
    wire [DATA_W-1:0] arrive_data = stage_zero_reg[1] ? {DATA_W{1'b0}} : hbr_rsp_data;

    // Release or unpin the source once its last beat is read
    always @(posedge clk) begin
        if (rst) begin
            rel_valid_reg   <= 1'b0;
            unpin_valid_reg <= 1'b0;
        end else begin
            rel_valid_reg   <= arrive && stage_last_reg[1] && (stage_end_reg[1] == END_RELEASE);
            unpin_valid_reg <= arrive && stage_last_reg[1] && (stage_end_reg[1] == END_UNPIN);
        end
        end_slot_reg <= stage_slot_reg[1];
    end

    assign rel_valid = rel_valid_reg && !rst;
    assign rel_slot = end_slot_reg;
    assign unpin_valid = unpin_valid_reg && !rst;
    assign unpin_slot = end_slot_reg;

    // Hand the head to M2H or to the merge write
    wire head_valid = (fill_reg != {FILL_W{1'b0}});
    wire head_merge = queue_merge_reg[0];
    wire m2h_take = m_axis_m2h_tvalid && m_axis_m2h_tready;
    wire merge_take = write_valid && write_ready;
    wire pop = m2h_take || merge_take;
    wire [FILL_W-1:0] fill_after = fill_reg - (pop ? FILL_ONE : {FILL_W{1'b0}});

    assign m_axis_m2h_tvalid = head_valid && !head_merge && !rst;
    assign m_axis_m2h_tdata = queue_data_reg[0];
    assign m_axis_m2h_tid = queue_name_reg[0][NAME_W-1:CHUNK_W];
    assign m_axis_m2h_tuser = queue_name_reg[0][CHUNK_W-1:0];
    assign m_axis_m2h_tlast = queue_last_reg[0];

    assign write_valid = head_valid && head_merge && !rst;
    assign write_slot = queue_name_reg[0][BEAT_W+:SLOT_W];
    assign write_beat = queue_name_reg[0][BEAT_W-1:0];
    assign write_data = queue_data_reg[0];

    // Shift the queue on a pop and append arriving beats
    integer i;
    always @(posedge clk) begin
        if (rst) begin
            fill_reg <= {FILL_W{1'b0}};
        end else begin
            fill_reg <= fill_after + (arrive ? FILL_ONE : {FILL_W{1'b0}});
        end
        for (i = 0; i < DEPTH; i = i + 1) begin
            if (arrive && (fill_after == i[FILL_W-1:0])) begin
                queue_data_reg[i]  <= arrive_data;
                queue_merge_reg[i] <= stage_merge_reg[1];
                queue_last_reg[i]  <= stage_last_reg[1];
                queue_name_reg[i]  <= stage_name_reg[1];
            end else if (pop && (i < DEPTH - 1)) begin
                queue_data_reg[i]  <= queue_data_reg[(i+1)%DEPTH];
                queue_merge_reg[i] <= queue_merge_reg[(i+1)%DEPTH];
                queue_last_reg[i]  <= queue_last_reg[(i+1)%DEPTH];
                queue_name_reg[i]  <= queue_name_reg[(i+1)%DEPTH];
            end
        end
    end

    // Count beats issued and not yet handed on
    always @(posedge clk) begin
        if (rst) begin
            used_reg <= {FILL_W{1'b0}};
        end else begin
            used_reg <= used_reg + (issue ? FILL_ONE : {FILL_W{1'b0}}) - (pop ? FILL_ONE : {FILL_W{1'b0}});
        end
    end

    // Report whole packets and finished fills
    always @(posedge clk) begin
        if (rst) begin
            rout_done_reg  <= 1'b0;
            merge_done_reg <= 1'b0;
        end else begin
            rout_done_reg  <= m2h_take && m_axis_m2h_tlast;
            merge_done_reg <= merge_take && queue_last_reg[0];
        end
        rout_done_tag_reg <= m_axis_m2h_tid;
    end

    assign rout_done_valid = rout_done_reg && !rst;
    assign rout_done_tag = rout_done_tag_reg;
    assign merge_done_valid = merge_done_reg && !rst;

    assign out_busy = job_valid_reg || (used_reg != {FILL_W{1'b0}});

endmodule
