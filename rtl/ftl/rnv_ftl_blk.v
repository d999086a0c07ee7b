// Superblock manager
`include "rnv_ftl_defs.vh"

module rnv_ftl_blk (
    input wire clk,
    input wire rst,

    // Configuration
    input wire [`RNV_FTL_NUM_DIES-1:0] cfg_die_mask,
    input wire [      `RNV_FTL_SB_W:0] cfg_wm_reserve,
    input wire [`RNV_FTL_BSHIFT_W-1:0] cfg_bucket_shift,
    input wire [  `RNV_FTL_PAGE_W-1:0] cfg_last_page,

    // Valid-unit counts
    input  wire                     vpc_valid,
    output wire                     vpc_ready,
    input  wire                     vpc_inc,
    input  wire [`RNV_FTL_SB_W-1:0] vpc_inc_sb,
    input  wire                     vpc_dec,
    input  wire [`RNV_FTL_SB_W-1:0] vpc_dec_sb,

    // Superblocks for the write streams
    input  wire                         sbq_req_valid,
    output wire                         sbq_req_ready,
    input  wire [`RNV_FTL_STREAM_W-1:0] sbq_req_stream,
    output wire                         sbq_rsp_valid,
    output wire [    `RNV_FTL_SB_W-1:0] sbq_rsp_sb,
    output wire [`RNV_FTL_NUM_DIES-1:0] sbq_rsp_dies,
    input  wire                         sbc_valid,
    input  wire [    `RNV_FTL_SB_W-1:0] sbc_sb,
    input  wire                         pfail_valid,
    input  wire [    `RNV_FTL_SB_W-1:0] pfail_sb,
    input  wire [   `RNV_FTL_DIE_W-1:0] pfail_die,

    // Table access and free list loading
    input  wire                      tbl_req_valid,
    output wire                      tbl_req_ready,
    input  wire                      tbl_req_write,
    input  wire [ `RNV_FTL_SB_W-1:0] tbl_req_sb,
    input  wire [`RNV_FTL_SBE_W-1:0] tbl_req_entry,
    output wire                      tbl_rsp_valid,
    output wire [`RNV_FTL_SBE_W-1:0] tbl_rsp_entry,
    input  wire                      free_push_valid,
    output wire                      free_push_ready,
    input  wire [ `RNV_FTL_SB_W-1:0] free_push_sb,

    // Free levels
    output wire [          `RNV_FTL_SB_W:0] free_count,
    output wire [`RNV_FTL_FREE_UNITS_W-1:0] free_units,

    // Victims
    input  wire                         vic_req_valid,
    output wire                         vic_req_ready,
    input  wire                         vic_req_named,
    input  wire [    `RNV_FTL_SB_W-1:0] vic_req_sb,
    input  wire [   `RNV_FTL_VPC_W-1:0] vic_req_room,
    output wire                         vic_rsp_valid,
    output wire                         vic_rsp_found,
    output wire [    `RNV_FTL_SB_W-1:0] vic_rsp_sb,
    output wire [   `RNV_FTL_VPC_W-1:0] vic_rsp_vpc,
    output wire [`RNV_FTL_NUM_DIES-1:0] vic_rsp_dies,
    output wire                         vic_rsp_map,
    output wire                         vic_zero,
    input  wire                         sbu_valid,
    output wire                         sbu_ready,
    input  wire                         sbu_free,
    input  wire [    `RNV_FTL_SB_W-1:0] sbu_sb,
    input  wire [`RNV_FTL_NUM_DIES-1:0] sbu_dies
);

    localparam SB_W = `RNV_FTL_SB_W;
    localparam VPC_W = `RNV_FTL_VPC_W;
    localparam DIES = `RNV_FTL_NUM_DIES;
    localparam SBE_W = `RNV_FTL_SBE_W;
    localparam UNITS_W = `RNV_FTL_FREE_UNITS_W;
    localparam BUCKET_W = `RNV_FTL_BUCKET_W;
    localparam ROWS = `RNV_FTL_NUM_BUCKETS * 4;
    localparam ROW_W = BUCKET_W + 2;
    localparam WORD_W = 256;
    localparam BIT_W = 8;
    localparam PEND_W = 64;
    localparam PAGES_W = `RNV_FTL_PAGE_W + 1;
    localparam DCNT_W = `RNV_FTL_DIE_W + 1;

    localparam [3:0] S_IDLE = 4'd0;
    localparam [3:0] S_RD = 4'd1;
    localparam [3:0] S_WR = 4'd2;
    localparam [3:0] S_BRD1 = 4'd3;
    localparam [3:0] S_BWR1 = 4'd4;
    localparam [3:0] S_BRD2 = 4'd5;
    localparam [3:0] S_BWR2 = 4'd6;
    localparam [3:0] S_LRD = 4'd7;
    localparam [3:0] S_LWR = 4'd8;
    localparam [3:0] S_PRD = 4'd9;
    localparam [3:0] S_PWR = 4'd10;
    localparam [3:0] S_FIND1 = 4'd11;
    localparam [3:0] S_FIND2 = 4'd12;
    localparam [3:0] S_ACK = 4'd13;
    localparam [3:0] S_DEC = 4'd14;

    localparam [2:0] OP_SBC = 3'd0;
    localparam [2:0] OP_PFAIL = 3'd1;
    localparam [2:0] OP_SBU = 3'd2;
    localparam [2:0] OP_VIC = 3'd3;
    localparam [2:0] OP_SBQ = 3'd4;
    localparam [2:0] OP_VPC = 3'd5;
    localparam [2:0] OP_TBL = 3'd6;
    localparam [2:0] OP_PUSH = 3'd7;

    localparam [BUCKET_W-1:0] BUCKET_MAX = {BUCKET_W{1'b1}};
    localparam [SB_W:0] COUNT_ONE = 1;
    localparam [VPC_W-1:0] VPC_ONE = 1;

    // Bucket of a valid-unit count
    function [BUCKET_W-1:0] bucket_of;
        input [VPC_W-1:0] vpc;
        input [`RNV_FTL_BSHIFT_W-1:0] shift;
        reg [VPC_W-1:0] shifted;
        begin
            shifted = vpc >> shift;
            if (shifted > {{(VPC_W - BUCKET_W) {1'b0}}, BUCKET_MAX}) begin
                bucket_of = BUCKET_MAX;
            end else begin
                bucket_of = shifted[BUCKET_W-1:0];
            end
        end
    endfunction

    // Number of dies in a mask
    function [DCNT_W-1:0] die_count;
        input [DIES-1:0] mask;
        integer i;
        begin
            die_count = {DCNT_W{1'b0}};
            for (i = 0; i < DIES; i = i + 1) begin
                die_count = die_count + {{(DCNT_W - 1) {1'b0}}, mask[i]};
            end
        end
    endfunction

    reg [3:0] state_reg;
    reg [2:0] op_reg;
    reg phase_reg;
    reg [SB_W-1:0] sb_reg;
    reg link_reg;
    reg bset_reg;
    reg [ROW_W-1:0] bclr_row_reg;
    reg [ROW_W-1:0] bset_row_reg;
    reg [ROW_W-1:0] find_row_reg;
    reg [ROWS-1:0] summary_reg;

    reg [VPC_W-1:0] ent_vpc_reg;
    reg [DIES-1:0] ent_dies_reg;
    reg ent_map_reg;
    reg found_reg;

    reg [SB_W-1:0] head_reg;
    reg [SB_W-1:0] tail_reg;
    reg [SB_W:0] count_reg;

    reg vic_valid_reg;
    reg [SB_W-1:0] vic_sb_reg;

    reg u1_valid_reg;
    reg u1_sub_reg;
    reg [DCNT_W-1:0] u1_dies_reg;
    reg u2_valid_reg;
    reg u2_sub_reg;
    reg [UNITS_W-1:0] u2_units_reg;
    reg [UNITS_W-1:0] free_units_reg;

    reg sbq_rsp_valid_reg;
    reg vic_rsp_valid_reg;
    reg tbl_rsp_valid_reg;
    reg vic_zero_reg;

    /* verilator lint_off UNUSEDSIGNAL */
    // Read only by the bound checker
    reg vpc_fault_reg;
    wire sbc_q_in_ready;
    wire pfail_q_in_ready;
    wire [2:0] sbc_q_count;
    wire [2:0] pfail_q_count;
    wire bit_found;
    /* verilator lint_on UNUSEDSIGNAL */

    // Queues for the pulse inputs
    wire sbc_q_valid;
    wire [SB_W-1:0] sbc_q_sb;
    wire pfail_q_valid;
    wire [SB_W+`RNV_FTL_DIE_W-1:0] pfail_q_data;
    wire [SB_W-1:0] pfail_q_sb = pfail_q_data[SB_W+`RNV_FTL_DIE_W-1:`RNV_FTL_DIE_W];
    wire [`RNV_FTL_DIE_W-1:0] pfail_q_die = pfail_q_data[`RNV_FTL_DIE_W-1:0];

    wire in_ack = (state_reg == S_ACK);
    wire live = !rst;

    rnv_fifo #(
        .WIDTH    (SB_W),
        .DEPTH_LOG(2)
    ) u_sbc_q (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (sbc_valid),
        .in_ready (sbc_q_in_ready),
        .in_data  (sbc_sb),
        .out_valid(sbc_q_valid),
        .out_ready(in_ack && (op_reg == OP_SBC)),
        .out_data (sbc_q_sb),
        .count    (sbc_q_count)
    );

    rnv_fifo #(
        .WIDTH    (SB_W + `RNV_FTL_DIE_W),
        .DEPTH_LOG(2)
    ) u_pfail_q (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (pfail_valid),
        .in_ready (pfail_q_in_ready),
        .in_data  ({pfail_sb, pfail_die}),
        .out_valid(pfail_q_valid),
        .out_ready(in_ack && (op_reg == OP_PFAIL)),
        .out_data (pfail_q_data),
        .count    (pfail_q_count)
    );

    // Table, bucket and pending-retirement memories
    reg tab_ce;
    reg tab_we;
    reg [SB_W-1:0] tab_addr;
    reg [SBE_W-1:0] tab_wdata;
    wire [SBE_W-1:0] tab_rdata;

    reg bkt_ce;
    reg bkt_we;
    reg [ROW_W-1:0] bkt_row;
    reg [WORD_W-1:0] bkt_wdata;
    wire [WORD_W-1:0] bkt_rdata;

    wire [SB_W-1:0] pend_sb = (op_reg == OP_PFAIL) ? pfail_q_sb : sb_reg;
    wire [1:0] pend_lane = pend_sb[1:0];
    reg pend_ce;
    reg pend_we;
    reg [PEND_W-1:0] pend_wdata;
    wire [PEND_W-1:0] pend_rdata;

    rnv_ftl_blk_table u_table (
        .clk  (clk),
        .ce   (tab_ce),
        .we   (tab_we),
        .addr (tab_addr),
        .wdata(tab_wdata),
        .rdata(tab_rdata)
    );

    rnv_ram_sp #(
        .DEPTH (256),
        .WIDTH (WORD_W),
        .ADDR_W(8)
    ) u_buckets (
        .clk  (clk),
        .ce   (bkt_ce),
        .we   (bkt_we),
        .addr ({1'b0, bkt_row}),
        .wdata(bkt_wdata),
        .rdata(bkt_rdata)
    );

    rnv_ram_sp #(
        .DEPTH (256),
        .WIDTH (PEND_W),
        .ADDR_W(8)
    ) u_pending (
        .clk  (clk),
        .ce   (pend_ce),
        .we   (pend_we),
        .addr (pend_sb[SB_W-1:2]),
        .wdata(pend_wdata),
        .rdata(pend_rdata)
    );

    // Fields of the entry just read
    wire [VPC_W-1:0] rd_vpc = tab_rdata[`RNV_FTL_SBE_VPC];
    wire [`RNV_FTL_SBST_W-1:0] rd_state = tab_rdata[`RNV_FTL_SBE_STATE];
    wire [`RNV_FTL_ERASE_CNT_W-1:0] rd_erases = tab_rdata[`RNV_FTL_SBE_ERASES];
    wire [DIES-1:0] rd_dies = tab_rdata[`RNV_FTL_SBE_DIES];
    wire rd_closed = (rd_state == `RNV_FTL_SBST_CLOSED);
    wire rd_free = (rd_state == `RNV_FTL_SBST_FREE);
    wire [BUCKET_W-1:0] rd_bucket = bucket_of(rd_vpc, cfg_bucket_shift);

    // Pending-retirement mask of the current superblock
    wire [DIES-1:0] pend_mask = pend_rdata[{pend_lane, 4'b0000}+:DIES];

    // Count changes of a valid-unit transfer
    wire rd_at_zero = (rd_vpc == {VPC_W{1'b0}});
    wire [VPC_W-1:0] vpc_new = phase_reg ? (rd_at_zero ? rd_vpc : rd_vpc - VPC_ONE) : rd_vpc + VPC_ONE;
    wire [BUCKET_W-1:0] vpc_new_bucket = bucket_of(vpc_new, cfg_bucket_shift);

    // Precompute the bucket edges from the shift, so a count change is classed
    // from the table read by masks and compares alone, without the adder and shifter
    wire [VPC_W-1:0] mask_narrow = ~({VPC_W{1'b1}} << cfg_bucket_shift);
    wire [63:0] cap_wide = {{(64 - BUCKET_W) {1'b0}}, BUCKET_MAX} << cfg_bucket_shift;
    reg [VPC_W-1:0] low_mask_reg;
    reg [VPC_W:0] cap_edge_reg;

    always @(posedge clk) begin
        low_mask_reg <= mask_narrow;
        cap_edge_reg <= (cap_wide[63:VPC_W] != {(64 - VPC_W) {1'b0}}) ? {1'b1, {VPC_W{1'b0}}} : {1'b0, cap_wide[VPC_W-1:0]};
    end

    // An increment crosses an edge from low bits all ones below the top bucket, a decrement
    // from low bits all zero at or below its start
    wire low_ones = ((rd_vpc & low_mask_reg) == low_mask_reg);
    wire low_zero = ((rd_vpc & low_mask_reg) == {VPC_W{1'b0}});
    wire inc_move = low_ones && ({1'b0, rd_vpc} < cap_edge_reg);
    wire dec_move = low_zero && !rd_at_zero && ({1'b0, rd_vpc} <= cap_edge_reg);
    wire vpc_move = rd_closed && (phase_reg ? dec_move : inc_move);

    // Victim check: a named superblock may also be a parked one that firmware releases
    wire rd_parked = (rd_state == `RNV_FTL_SBST_PARKED);
    wire vic_ok = (rd_closed && (vic_req_named || (rd_vpc <= vic_req_room))) || (vic_req_named && rd_parked);

    // Entry loaded by firmware
    wire [`RNV_FTL_SBST_W-1:0] tbl_new_state = tbl_req_entry[`RNV_FTL_SBE_STATE];
    wire tbl_new_free = (tbl_new_state == `RNV_FTL_SBST_FREE);
    wire tbl_new_closed = (tbl_new_state == `RNV_FTL_SBST_CLOSED);
    wire [BUCKET_W-1:0] tbl_new_bucket = bucket_of(tbl_req_entry[`RNV_FTL_SBE_VPC], cfg_bucket_shift);

    // Dies left when a victim is freed
    wire [DIES-1:0] freed_dies = rd_dies & ~sbu_dies & ~pend_mask;

    // Compose the entry written back
    reg [SBE_W-1:0] wr_entry;
    reg wr_enable;

    always @(*) begin
        wr_entry  = tab_rdata;
        wr_enable = 1'b0;
        case (op_reg)
            OP_SBC: begin
                wr_entry[`RNV_FTL_SBE_STATE] = `RNV_FTL_SBST_CLOSED;
                wr_enable = 1'b1;
            end
            OP_VPC: begin
                // A free entry's count field holds the free-list link, so it is never counted.
                wr_entry[`RNV_FTL_SBE_VPC] = vpc_new;
                wr_enable = !rd_free;
            end
            OP_VIC: begin
                wr_entry[`RNV_FTL_SBE_STATE] = `RNV_FTL_SBST_VICTIM;
                wr_enable = vic_ok;
            end
            OP_SBQ: begin
                wr_entry[`RNV_FTL_SBE_STATE] = `RNV_FTL_SBST_OPEN;
                wr_entry[`RNV_FTL_SBE_MAP] = (sbq_req_stream == `RNV_FTL_STREAM_MAP);
                wr_entry[`RNV_FTL_SBE_VPC] = {VPC_W{1'b0}};
                wr_enable = 1'b1;
            end
            OP_SBU: begin
                if (sbu_free) begin
                    wr_entry[`RNV_FTL_SBE_STATE]  = `RNV_FTL_SBST_FREE;
                    wr_entry[`RNV_FTL_SBE_ERASES] = rd_erases + 1'b1;
                    wr_entry[`RNV_FTL_SBE_DIES]   = freed_dies;
                end else begin
                    wr_entry[`RNV_FTL_SBE_STATE] = `RNV_FTL_SBST_PARKED;
                end
                wr_enable = 1'b1;
            end
            OP_TBL: begin
                // A FREE entry keeps its link to the next free superblock.
                wr_entry = tbl_req_entry;
                if (tbl_new_free) begin
                    wr_entry[`RNV_FTL_SBE_VPC] = rd_vpc;
                end
                wr_enable = 1'b1;
            end
            default: begin
                wr_enable = 1'b0;
            end
        endcase
    end

    // Next free superblock linked from a FREE entry
    wire [SB_W-1:0] rd_next = rd_vpc[SB_W-1:0];
    wire [SBE_W-1:0] link_entry = {tab_rdata[SBE_W-1:VPC_W], {(VPC_W - SB_W) {1'b0}}, sb_reg};

    // Lowest non-empty bucket word
    wire row_found;
    wire [ROW_W-1:0] row_index;
    wire [BIT_W-1:0] bit_index;

    rnv_find #(
        .N    (ROWS),
        .IDX_W(ROW_W)
    ) u_find_row (
        .bits (summary_reg),
        .found(row_found),
        .index(row_index)
    );

    rnv_find #(
        .N    (WORD_W),
        .IDX_W(BIT_W)
    ) u_find_bit (
        .bits (bkt_rdata),
        .found(bit_found),
        .index(bit_index)
    );

    // Bucket word updates
    wire [WORD_W-1:0] sb_bit = {{(WORD_W - 1) {1'b0}}, 1'b1} << sb_reg[BIT_W-1:0];
    wire [WORD_W-1:0] clr_word = (summary_reg[bclr_row_reg] ? bkt_rdata : {WORD_W{1'b0}}) & ~sb_bit;
    wire [WORD_W-1:0] set_word = (summary_reg[bset_row_reg] ? bkt_rdata : {WORD_W{1'b0}}) | sb_bit;

    // Pending-retirement word updates
    wire [PEND_W-1:0] pend_lane_bits = {{(PEND_W - DIES) {1'b0}}, {DIES{1'b1}}} << {pend_lane, 4'b0000};
    wire [PEND_W-1:0] pend_die_bit = {{(PEND_W - 1) {1'b0}}, 1'b1} << {pend_lane, pfail_q_die};

    // Start of an operation
    wire sbq_start_ok = (count_reg != {(SB_W + 1) {1'b0}}) &&
        ((sbq_req_stream != `RNV_FTL_STREAM_HOST) || (count_reg > cfg_wm_reserve));

    // After a write: the decrement, the link or the answer
    wire post_dec = (op_reg == OP_VPC) && !phase_reg && vpc_dec;
    wire post_link = link_reg && (count_reg != {(SB_W + 1) {1'b0}});
    wire [3:0] post_state = post_dec ? S_DEC : (post_link ? S_LRD : S_ACK);

    // Memory ports
    always @(*) begin
        tab_ce     = 1'b0;
        tab_we     = 1'b0;
        tab_addr   = sb_reg;
        tab_wdata  = wr_entry;
        bkt_ce     = 1'b0;
        bkt_we     = 1'b0;
        bkt_row    = find_row_reg;
        bkt_wdata  = set_word;
        pend_ce    = 1'b0;
        pend_we    = 1'b0;
        pend_wdata = pend_rdata & ~pend_lane_bits;
        case (state_reg)
            S_RD: begin
                tab_ce  = 1'b1;
                pend_ce = (op_reg == OP_SBU) || (op_reg == OP_TBL);
            end
            S_WR: begin
                tab_ce  = wr_enable;
                tab_we  = 1'b1;
                pend_ce = ((op_reg == OP_SBU) && sbu_free) || (op_reg == OP_TBL);
                pend_we = 1'b1;
            end
            S_LRD: begin
                tab_ce   = 1'b1;
                tab_addr = tail_reg;
            end
            S_LWR: begin
                tab_ce    = 1'b1;
                tab_we    = 1'b1;
                tab_addr  = tail_reg;
                tab_wdata = link_entry;
            end
            S_PRD: begin
                pend_ce = 1'b1;
            end
            S_PWR: begin
                pend_ce    = 1'b1;
                pend_we    = 1'b1;
                pend_wdata = pend_rdata | pend_die_bit;
            end
            S_FIND1: begin
                bkt_ce = 1'b1;
            end
            S_BRD1: begin
                bkt_ce  = 1'b1;
                bkt_row = bclr_row_reg;
            end
            S_BWR1: begin
                bkt_ce    = 1'b1;
                bkt_we    = 1'b1;
                bkt_row   = bclr_row_reg;
                bkt_wdata = clr_word;
            end
            S_BRD2: begin
                bkt_ce  = 1'b1;
                bkt_row = bset_row_reg;
            end
            S_BWR2: begin
                bkt_ce  = 1'b1;
                bkt_we  = 1'b1;
                bkt_row = bset_row_reg;
            end
            S_ACK: begin
                tab_ce   = (op_reg == OP_TBL) && !tbl_req_write;
                tab_addr = tbl_req_sb;
            end
            default: begin
                tab_ce = 1'b0;
            end
        endcase
    end

    // Sequence one operation at a time
    always @(posedge clk) begin
        if (rst) begin
            state_reg     <= S_IDLE;
            op_reg        <= OP_SBC;
            phase_reg     <= 1'b0;
            link_reg      <= 1'b0;
            bset_reg      <= 1'b0;
            found_reg     <= 1'b0;
            summary_reg   <= {ROWS{1'b0}};
            head_reg      <= {SB_W{1'b0}};
            tail_reg      <= {SB_W{1'b0}};
            count_reg     <= {(SB_W + 1) {1'b0}};
            vic_valid_reg <= 1'b0;
        end else begin
            case (state_reg)
                S_IDLE: begin
                    phase_reg <= 1'b0;
                    link_reg  <= 1'b0;
                    bset_reg  <= 1'b0;
                    found_reg <= 1'b0;
                    if (sbc_q_valid) begin
                        op_reg    <= OP_SBC;
                        sb_reg    <= sbc_q_sb;
                        state_reg <= S_RD;
                    end else if (pfail_q_valid) begin
                        op_reg    <= OP_PFAIL;
                        state_reg <= S_PRD;
                    end else if (sbu_valid) begin
                        op_reg    <= OP_SBU;
                        sb_reg    <= sbu_sb;
                        link_reg  <= sbu_free;
                        state_reg <= S_RD;
                    end else if (vic_req_valid) begin
                        op_reg <= OP_VIC;
                        if (vic_req_named) begin
                            sb_reg    <= vic_req_sb;
                            state_reg <= S_RD;
                        end else if (row_found) begin
                            find_row_reg <= row_index;
                            state_reg    <= S_FIND1;
                        end else begin
                            state_reg <= S_ACK;
                        end
                    end else if (sbq_req_valid && sbq_start_ok) begin
                        op_reg    <= OP_SBQ;
                        sb_reg    <= head_reg;
                        state_reg <= S_RD;
                    end else if (vpc_valid) begin
                        op_reg    <= OP_VPC;
                        phase_reg <= !vpc_inc;
                        sb_reg    <= vpc_inc ? vpc_inc_sb : vpc_dec_sb;
                        state_reg <= (vpc_inc || vpc_dec) ? S_RD : S_ACK;
                    end else if (tbl_req_valid) begin
                        op_reg    <= OP_TBL;
                        sb_reg    <= tbl_req_sb;
                        state_reg <= tbl_req_write ? S_RD : S_ACK;
                    end else if (free_push_valid) begin
                        op_reg    <= OP_PUSH;
                        sb_reg    <= free_push_sb;
                        link_reg  <= 1'b1;
                        state_reg <= S_RD;
                    end
                end

                S_FIND1: begin
                    state_reg <= S_FIND2;
                end

                S_FIND2: begin
                    sb_reg    <= {find_row_reg[1:0], bit_index};
                    state_reg <= S_RD;
                end

                S_RD: begin
                    state_reg <= S_WR;
                end

                S_WR: begin
                    ent_vpc_reg  <= rd_vpc;
                    ent_dies_reg <= rd_dies;
                    ent_map_reg  <= tab_rdata[`RNV_FTL_SBE_MAP];
                    bclr_row_reg <= {rd_bucket, sb_reg[SB_W-1:BIT_W]};
                    case (op_reg)
                        OP_SBC: begin
                            bset_reg     <= 1'b1;
                            bset_row_reg <= {rd_bucket, sb_reg[SB_W-1:BIT_W]};
                            state_reg    <= S_BRD2;
                        end
                        OP_VPC: begin
                            bset_reg     <= vpc_move;
                            bset_row_reg <= {vpc_new_bucket, sb_reg[SB_W-1:BIT_W]};
                            state_reg    <= vpc_move ? S_BRD1 : post_state;
                        end
                        OP_VIC: begin
                            found_reg <= vic_ok;
                            state_reg <= (vic_ok && rd_closed) ? S_BRD1 : S_ACK;
                        end
                        OP_SBQ: begin
                            head_reg  <= rd_next;
                            count_reg <= count_reg - COUNT_ONE;
                            state_reg <= S_ACK;
                        end
                        OP_TBL: begin
                            bset_reg     <= tbl_new_closed;
                            bset_row_reg <= {tbl_new_bucket, sb_reg[SB_W-1:BIT_W]};
                            state_reg    <= rd_closed ? S_BRD1 : (tbl_new_closed ? S_BRD2 : S_ACK);
                        end
                        default: begin
                            state_reg <= post_state;
                        end
                    endcase
                end

                S_BRD1: begin
                    state_reg <= S_BWR1;
                end

                S_BWR1: begin
                    summary_reg[bclr_row_reg] <= (clr_word != {WORD_W{1'b0}});
                    state_reg <= bset_reg ? S_BRD2 : post_state;
                end

                S_BRD2: begin
                    state_reg <= S_BWR2;
                end

                S_BWR2: begin
                    summary_reg[bset_row_reg] <= 1'b1;
                    state_reg <= post_state;
                end

                // Turn to the decrement in a cycle of its own, so the table read never steers sb_reg
                S_DEC: begin
                    phase_reg <= 1'b1;
                    sb_reg    <= vpc_dec_sb;
                    state_reg <= S_RD;
                end

                S_LRD: begin
                    state_reg <= S_LWR;
                end

                S_LWR: begin
                    state_reg <= S_ACK;
                end

                S_PRD: begin
                    state_reg <= S_PWR;
                end

                S_PWR: begin
                    state_reg <= S_ACK;
                end

                S_ACK: begin
                    state_reg <= S_IDLE;
                    if (link_reg) begin
                        tail_reg  <= sb_reg;
                        count_reg <= count_reg + COUNT_ONE;
                        if (count_reg == {(SB_W + 1) {1'b0}}) begin
                            head_reg <= sb_reg;
                        end
                    end
                    if ((op_reg == OP_VIC) && found_reg) begin
                        vic_valid_reg <= 1'b1;
                        vic_sb_reg    <= sb_reg;
                    end
                    if ((op_reg == OP_SBU) && (sb_reg == vic_sb_reg)) begin
                        vic_valid_reg <= 1'b0;
                    end
                end

                default: begin
                    state_reg <= S_IDLE;
                end
            endcase
        end
    end

    // Keep the unit capacity of the free list, in three stages
    wire u_start = (state_reg == S_WR) &&
        ((op_reg == OP_SBQ) || (op_reg == OP_PUSH) || ((op_reg == OP_SBU) && sbu_free));
    wire [DIES-1:0] u_dies = ((op_reg == OP_SBU) ? freed_dies : rd_dies) & cfg_die_mask;
    wire [PAGES_W-1:0] pages = {1'b0, cfg_last_page} + 1'b1;
    wire [DCNT_W+PAGES_W-1:0] u_product = {{PAGES_W{1'b0}}, u1_dies_reg} * {{DCNT_W{1'b0}}, pages};

    always @(posedge clk) begin
        if (rst) begin
            u1_valid_reg   <= 1'b0;
            u2_valid_reg   <= 1'b0;
            free_units_reg <= {UNITS_W{1'b0}};
        end else begin
            u1_valid_reg <= u_start;
            u2_valid_reg <= u1_valid_reg;
            if (u2_valid_reg) begin
                free_units_reg <= u2_sub_reg ? free_units_reg - u2_units_reg : free_units_reg + u2_units_reg;
            end
        end
        u1_sub_reg   <= (op_reg == OP_SBQ);
        u1_dies_reg  <= die_count(u_dies);
        u2_sub_reg   <= u1_sub_reg;
        u2_units_reg <= {{(UNITS_W - DCNT_W - PAGES_W - 2) {1'b0}}, u_product, 2'b00};
    end

    // Answers and the zero count of the victim
    always @(posedge clk) begin
        if (rst) begin
            sbq_rsp_valid_reg <= 1'b0;
            vic_rsp_valid_reg <= 1'b0;
            tbl_rsp_valid_reg <= 1'b0;
            vic_zero_reg      <= 1'b0;
            vpc_fault_reg     <= 1'b0;
        end else begin
            sbq_rsp_valid_reg <= in_ack && (op_reg == OP_SBQ);
            vic_rsp_valid_reg <= in_ack && (op_reg == OP_VIC);
            tbl_rsp_valid_reg <= in_ack && (op_reg == OP_TBL) && !tbl_req_write;
            vic_zero_reg <= (state_reg == S_WR) && (op_reg == OP_VPC) && phase_reg && !rd_at_zero &&
                (vpc_new == {VPC_W{1'b0}}) && vic_valid_reg && (sb_reg == vic_sb_reg);
            vpc_fault_reg <= (state_reg == S_WR) && (op_reg == OP_VPC) && (rd_free || (phase_reg && rd_at_zero));
        end
    end

    // A FREE entry reads with VPC 0, because the field holds the free-list link.
    wire rsp_free = (tab_rdata[`RNV_FTL_SBE_STATE] == `RNV_FTL_SBST_FREE);
    assign tbl_rsp_entry   = rsp_free ? {tab_rdata[SBE_W-1:VPC_W], {VPC_W{1'b0}}} : tab_rdata;

    assign vpc_ready       = live && in_ack && (op_reg == OP_VPC);
    assign sbq_req_ready   = live && in_ack && (op_reg == OP_SBQ);
    assign tbl_req_ready   = live && in_ack && (op_reg == OP_TBL);
    assign free_push_ready = live && in_ack && (op_reg == OP_PUSH);
    assign vic_req_ready   = live && in_ack && (op_reg == OP_VIC);
    assign sbu_ready       = live && in_ack && (op_reg == OP_SBU);

    assign sbq_rsp_valid   = live && sbq_rsp_valid_reg;
    assign sbq_rsp_sb      = sb_reg;
    assign sbq_rsp_dies    = ent_dies_reg & cfg_die_mask;
    assign tbl_rsp_valid   = live && tbl_rsp_valid_reg;

    assign vic_rsp_valid   = live && vic_rsp_valid_reg;
    assign vic_rsp_found   = found_reg;
    assign vic_rsp_sb      = sb_reg;
    assign vic_rsp_vpc     = ent_vpc_reg;
    assign vic_rsp_dies    = ent_dies_reg;
    assign vic_rsp_map     = ent_map_reg;
    assign vic_zero        = live && vic_zero_reg;

    assign free_count      = count_reg;
    assign free_units      = free_units_reg;

endmodule
