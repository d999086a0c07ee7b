// Superblock manager checker
`include "rnv_ftl_defs.vh"

// Every port of the unit is taken, whether or not a property reads it
/* verilator lint_off UNUSEDSIGNAL */
module rnv_ftl_blk_checker (
    input wire                             clk,
    input wire                             rst,
    input wire [    `RNV_FTL_NUM_DIES-1:0] cfg_die_mask,
    input wire [          `RNV_FTL_SB_W:0] cfg_wm_reserve,
    input wire [    `RNV_FTL_BSHIFT_W-1:0] cfg_bucket_shift,
    input wire [      `RNV_FTL_PAGE_W-1:0] cfg_last_page,
    input wire                             vpc_valid,
    input wire                             vpc_ready,
    input wire                             vpc_inc,
    input wire [        `RNV_FTL_SB_W-1:0] vpc_inc_sb,
    input wire                             vpc_dec,
    input wire [        `RNV_FTL_SB_W-1:0] vpc_dec_sb,
    input wire                             sbq_req_valid,
    input wire                             sbq_req_ready,
    input wire [    `RNV_FTL_STREAM_W-1:0] sbq_req_stream,
    input wire                             sbq_rsp_valid,
    input wire [        `RNV_FTL_SB_W-1:0] sbq_rsp_sb,
    input wire [    `RNV_FTL_NUM_DIES-1:0] sbq_rsp_dies,
    input wire                             sbc_valid,
    input wire [        `RNV_FTL_SB_W-1:0] sbc_sb,
    input wire                             pfail_valid,
    input wire [        `RNV_FTL_SB_W-1:0] pfail_sb,
    input wire [       `RNV_FTL_DIE_W-1:0] pfail_die,
    input wire                             tbl_req_valid,
    input wire                             tbl_req_ready,
    input wire                             tbl_req_write,
    input wire [        `RNV_FTL_SB_W-1:0] tbl_req_sb,
    input wire [       `RNV_FTL_SBE_W-1:0] tbl_req_entry,
    input wire                             tbl_rsp_valid,
    input wire [       `RNV_FTL_SBE_W-1:0] tbl_rsp_entry,
    input wire                             free_push_valid,
    input wire                             free_push_ready,
    input wire [        `RNV_FTL_SB_W-1:0] free_push_sb,
    input wire [          `RNV_FTL_SB_W:0] free_count,
    input wire [`RNV_FTL_FREE_UNITS_W-1:0] free_units,
    input wire                             vic_req_valid,
    input wire                             vic_req_ready,
    input wire                             vic_req_named,
    input wire [        `RNV_FTL_SB_W-1:0] vic_req_sb,
    input wire [       `RNV_FTL_VPC_W-1:0] vic_req_room,
    input wire                             vic_rsp_valid,
    input wire                             vic_rsp_found,
    input wire [        `RNV_FTL_SB_W-1:0] vic_rsp_sb,
    input wire [       `RNV_FTL_VPC_W-1:0] vic_rsp_vpc,
    input wire [    `RNV_FTL_NUM_DIES-1:0] vic_rsp_dies,
    input wire                             vic_rsp_map,
    input wire                             vic_zero,
    input wire                             sbu_valid,
    input wire                             sbu_ready,
    input wire                             sbu_free,
    input wire [        `RNV_FTL_SB_W-1:0] sbu_sb,
    input wire [    `RNV_FTL_NUM_DIES-1:0] sbu_dies,

    // Internal state
    input wire                     sbc_q_in_ready,
    input wire                     pfail_q_in_ready,
    input wire [              2:0] sbc_q_count,
    input wire [              2:0] pfail_q_count,
    input wire                     vpc_fault,
    input wire                     victim_valid,
    input wire [`RNV_FTL_SB_W-1:0] victim_sb,
    input wire                     pick_word,
    input wire                     pick_bit_found
);
    /* verilator lint_on UNUSEDSIGNAL */

    wire [5:0] readies = {vpc_ready, sbq_req_ready, tbl_req_ready, free_push_ready, vic_req_ready, sbu_ready};

    // Outputs idle in reset
    a_reset_quiet: assert property (@(posedge clk) rst |->
        (readies == 6'b0) && !sbq_rsp_valid && !tbl_rsp_valid && !vic_rsp_valid && !vic_zero);

    // One request is served at a time
    a_one_ready: assert property (@(posedge clk) disable iff (rst) $onehot0(readies));

    // Requesters hold their requests
    a_vpc_hold: assert property (@(posedge clk) disable iff (rst) vpc_valid && !vpc_ready |=>
        vpc_valid && $stable({vpc_inc, vpc_inc_sb, vpc_dec, vpc_dec_sb}));
    a_sbq_hold: assert property (@(posedge clk) disable iff (rst) sbq_req_valid && !sbq_req_ready |=>
        sbq_req_valid && $stable(sbq_req_stream));
    a_tbl_hold: assert property (@(posedge clk) disable iff (rst) tbl_req_valid && !tbl_req_ready |=>
        tbl_req_valid && $stable({tbl_req_write, tbl_req_sb, tbl_req_entry}));
    a_push_hold: assert property (@(posedge clk) disable iff (rst)
        free_push_valid && !free_push_ready |=> free_push_valid && $stable(free_push_sb));
    a_vic_hold: assert property (@(posedge clk) disable iff (rst) vic_req_valid && !vic_req_ready |=>
        vic_req_valid && $stable({vic_req_named, vic_req_sb, vic_req_room}));
    a_sbu_hold: assert property (@(posedge clk) disable iff (rst) sbu_valid && !sbu_ready |=>
        sbu_valid && $stable({sbu_free, sbu_sb, sbu_dies}));

    // Answers follow their transfers by one cycle
    a_sbq_rsp: assert property (@(posedge clk) disable iff (rst)
        sbq_rsp_valid == $past(sbq_req_valid && sbq_req_ready));
    a_vic_rsp: assert property (@(posedge clk) disable iff (rst)
        vic_rsp_valid == $past(vic_req_valid && vic_req_ready));
    a_tbl_rsp: assert property (@(posedge clk) disable iff (rst)
        tbl_rsp_valid == $past(tbl_req_valid && tbl_req_ready && !tbl_req_write));

    // The pulse queues never overflow
    a_sbc_room: assert property (@(posedge clk) disable iff (rst) sbc_valid |-> sbc_q_in_ready);
    a_pfail_room: assert property (@(posedge clk) disable iff (rst) pfail_valid |-> pfail_q_in_ready);

    // Queued closes and program failures are served first, so none waits long
    reg [7:0] sbc_wait;
    reg [7:0] pfail_wait;

    always @(posedge clk) begin
        if (rst) begin
            sbc_wait   <= 8'd0;
            pfail_wait <= 8'd0;
        end else begin
            sbc_wait   <= (sbc_q_count == 3'd0) || (sbc_q_count != $past(sbc_q_count)) ? 8'd0 : sbc_wait + 8'd1;
            pfail_wait <= (pfail_q_count == 3'd0) || (pfail_q_count != $past(pfail_q_count)) ? 8'd0 :
                pfail_wait + 8'd1;
        end
    end

    a_sbc_served: assert property (@(posedge clk) disable iff (rst) sbc_wait < 8'd40);
    a_pfail_served: assert property (@(posedge clk) disable iff (rst) pfail_wait < 8'd40);

    // Counts stay in range
    a_vpc_floor: assert property (@(posedge clk) disable iff (rst) !vpc_fault);
    a_free_max: assert property (@(posedge clk) disable iff (rst) free_count <= `RNV_FTL_NUM_SB);

    // The host stream never takes a reserve superblock (the count already fell by one at the transfer)
    a_host_reserve: assert property (@(posedge clk) disable iff (rst)
        sbq_req_valid && sbq_req_ready && (sbq_req_stream == `RNV_FTL_STREAM_HOST) |->
        free_count >= cfg_wm_reserve);

    // A summary bit set means its bucket word holds a superblock
    a_summary_word: assert property (@(posedge clk) disable iff (rst) pick_word |-> pick_bit_found);

    // A zero count is reported only for the victim
    a_zero_victim: assert property (@(posedge clk) disable iff (rst) vic_zero |-> victim_valid);

endmodule

bind rnv_ftl_blk rnv_ftl_blk_checker u_checker (
    .*,
    .sbc_q_in_ready  (sbc_q_in_ready),
    .pfail_q_in_ready(pfail_q_in_ready),
    .sbc_q_count     (sbc_q_count),
    .pfail_q_count   (pfail_q_count),
    .vpc_fault       (vpc_fault_reg),
    .victim_valid    (vic_valid_reg),
    .victim_sb       (vic_sb_reg),
    .pick_word       (state_reg == S_FIND2),
    .pick_bit_found  (bit_found)
);
