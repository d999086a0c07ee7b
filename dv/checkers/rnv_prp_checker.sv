// PRP walker assertions
`include "rnv_defs.vh"

module rnv_prp_checker (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 ctl_clear,
    input logic                                 ctl_stop,
    input logic                                 live_reg,
    input logic                                 disp_valid,
    input logic                                 disp_ready,
    input logic [`RNV_TAG_W-1:0]                disp_tag,
    input logic [`RNV_CLASS_W-1:0]              disp_class,
    input logic                                 prp_list_done,
    input logic                                 prp_slot_free,
    input logic                                 prp_write_slot_ok,
    input logic                                 prp_cmd_req_valid,
    input logic                                 prp_cmd_req_ready,
    input logic [`RNV_TAG_W:0]                  prp_cmd_req_addr,
    input logic                                 prp_cmd_req_write,
    input logic [`RNV_LANE_W-1:0]               prp_cmd_req_lane,
    input logic [63:0]                          prp_cmd_req_wdata,
    input logic                                 prp_cmd_rsp_valid,
    input logic                                 ttw_valid,
    input logic                                 ttw_ready,
    input logic [`RNV_TAG_W-1:0]                ttw_tag,
    input logic [`RNV_LEN_W-1:0]                ttw_len,
    input logic [2:0]                           ttw_unit_offset,
    input logic [`RNV_SLOT_W-1:0]               ttw_slot,
    input logic                                 ttw_slot_valid,
    input logic                                 ttw_write,
    input logic                                 ttr_req_valid,
    input logic                                 ttr_req_ready,
    input logic [`RNV_TAG_W-1:0]                ttr_req_tag,
    input logic                                 ttr_rsp_valid,
    input logic                                 rej_valid,
    input logic                                 rej_ready,
    input logic [`RNV_TAG_W-1:0]                rej_tag,
    input logic [`RNV_STATUS_W-1:0]             rej_status,
    input logic                                 list_ar_valid,
    input logic                                 list_ar_ready,
    input logic [`RNV_ADDR_W-1:0]               list_ar_addr,
    input logic [`RNV_AXI_LEN_W-1:0]            list_ar_len,
    input logic                                 list_r_valid,
    input logic                                 list_r_ready,
    input logic                                 list_r_last,
    input logic                                 m_media_cmd_valid,
    input logic                                 m_media_cmd_ready,
    input logic [`RNV_TAG_W-1:0]                m_media_cmd_tag,
    input logic [`RNV_OPC_W-1:0]                m_media_cmd_opcode,
    input logic [31:0]                          m_media_cmd_nsid,
    input logic [63:0]                          m_media_cmd_slba,
    input logic [31:0]                          m_media_cmd_cdw12,
    input logic [31:0]                          m_media_cmd_cdw13,
    input logic [31:0]                          m_media_cmd_cdw14,
    input logic [31:0]                          m_media_cmd_cdw15,
    input logic [`RNV_LEN_W-1:0]                m_media_cmd_len,
    input logic                                 h2m_cmd_valid,
    input logic [`RNV_TAG_W-1:0]                h2m_cmd_tag,
    input logic                                 media_acc_valid,
    input logic [`RNV_TAG_W-1:0]                media_acc_tag,
    input logic                                 h2m_res_req_valid,
    input logic                                 h2m_res_req_ready,
    input logic [`RNV_CHUNK_W-1:0]              h2m_res_req_chunk,
    input logic                                 h2m_res_rsp_valid,
    input logic                                 h2m_res_rsp_err,
    input logic                                 h2m_res_rsp_last,
    input logic [`RNV_ADDR_W-1:0]               h2m_res_rsp_addr0,
    input logic [`RNV_SEG_LEN_W-1:0]            h2m_res_rsp_len0,
    input logic [`RNV_ADDR_W-1:0]               h2m_res_rsp_addr1,
    input logic [`RNV_SEG_LEN_W-1:0]            h2m_res_rsp_len1,
    input logic                                 m2h_res_req_valid,
    input logic                                 m2h_res_req_ready,
    input logic [`RNV_CHUNK_W-1:0]              m2h_res_req_chunk,
    input logic                                 m2h_res_rsp_valid,
    input logic                                 m2h_res_rsp_err,
    input logic                                 m2h_res_rsp_last,
    input logic [`RNV_ADDR_W-1:0]               m2h_res_rsp_addr0,
    input logic [`RNV_SEG_LEN_W-1:0]            m2h_res_rsp_len0,
    input logic [`RNV_ADDR_W-1:0]               m2h_res_rsp_addr1,
    input logic [`RNV_SEG_LEN_W-1:0]            m2h_res_rsp_len1,
    input logic                                 tag_free_valid,
    input logic                                 tok_valid,
    input logic                                 tok_take,
    input logic                                 tok_reject,
    input logic                                 tok_list,
    input logic                                 list_start,
    input logic                                 list_idle,
    input logic [`RNV_TAG_W-1:0]                list_tag,
    input logic                                 list_slot_valid,
    input logic                                 list_ready_valid,
    input logic                                 list_ready_take,
    input logic                                 plain_valid,
    input logic                                 plain_take,
    input logic                                 list_fail_valid,
    input logic                                 rej_src_reg,
    input logic [`RNV_NUM_SLOTS-1:0]            slot_busy,
    input logic [`RNV_NUM_SLOTS-1:0]            slot_write,
    input logic [`RNV_NUM_SLOTS*`RNV_TAG_W-1:0] slot_owner_flat,
    input logic                                 slot_alloc,
    input logic [`RNV_SLOT_W-1:0]               slot_alloc_idx,
    input logic [4:0]                           list_beats_out,
    input logic                                 list_stage_busy
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (rst || ctl_clear);

    // Outstanding requests seen at the ports
    logic       h2m_out;
    logic       m2h_out;
    logic [`RNV_CHUNK_W-1:0] h2m_chunk;
    logic [`RNV_CHUNK_W-1:0] m2h_chunk;
    logic       cmd_out;
    logic       ttr_out;
    int         beats_expected;
    int         burst_left[$];
    int         burst_beat;

    always_ff @(posedge clk) begin
        if (rst || ctl_clear) begin
            h2m_out        <= 1'b0;
            m2h_out        <= 1'b0;
            cmd_out        <= 1'b0;
            ttr_out        <= 1'b0;
            beats_expected <= 0;
            burst_left.delete();
            burst_beat     <= 0;
        end else begin

            if (h2m_res_req_valid && h2m_res_req_ready) begin
                h2m_out   <= 1'b1;
                h2m_chunk <= h2m_res_req_chunk;
            end else if (h2m_res_rsp_valid) h2m_out <= 1'b0;
            if (m2h_res_req_valid && m2h_res_req_ready) begin
                m2h_out   <= 1'b1;
                m2h_chunk <= m2h_res_req_chunk;
            end else if (m2h_res_rsp_valid) m2h_out <= 1'b0;
            if (prp_cmd_req_valid && prp_cmd_req_ready) cmd_out <= 1'b1;
            else if (prp_cmd_rsp_valid) cmd_out <= 1'b0;
            if (ttr_req_valid && ttr_req_ready) ttr_out <= 1'b1;
            else if (ttr_rsp_valid) ttr_out <= 1'b0;
            beats_expected <= beats_expected + ((list_ar_valid && list_ar_ready) ? int'(list_ar_len) + 1 : 0)
                - ((list_r_valid && list_r_ready) ? 1 : 0);
            if (list_ar_valid && list_ar_ready) burst_left.push_back(int'(list_ar_len));
            if (list_r_valid && list_r_ready && burst_left.size() > 0) begin
                if (burst_beat == burst_left[0]) begin
                    void'(burst_left.pop_front());
                    burst_beat <= 0;
                end else begin
                    burst_beat <= burst_beat + 1;
                end
            end
        end
    end

    // Handshake payloads hold until taken
    a_disp_stable: assert property (disp_valid && !disp_ready && !ctl_clear |=> disp_valid && $stable({disp_tag, disp_class}));
    a_cmd_stable: assert property (prp_cmd_req_valid && !prp_cmd_req_ready && !ctl_clear
        |=> prp_cmd_req_valid && $stable({prp_cmd_req_addr, prp_cmd_req_write})
            && (!prp_cmd_req_write || $stable({prp_cmd_req_lane, prp_cmd_req_wdata})));
    a_ttr_stable: assert property (ttr_req_valid && !ttr_req_ready && !ctl_clear |=> ttr_req_valid && $stable(ttr_req_tag));
    a_ttw_stable: assert property (ttw_valid && !ttw_ready && !ctl_clear
        |=> ttw_valid && $stable({ttw_tag, ttw_len, ttw_unit_offset, ttw_slot, ttw_slot_valid, ttw_write}));
    a_rej_stable: assert property (rej_valid && !rej_ready && !ctl_clear |=> rej_valid && $stable({rej_tag, rej_status}));
    a_ar_stable: assert property (list_ar_valid && !list_ar_ready && !ctl_clear |=> list_ar_valid && $stable({list_ar_addr, list_ar_len}));
    a_media_stable: assert property (m_media_cmd_valid && !m_media_cmd_ready && !ctl_clear |=> m_media_cmd_valid && $stable({m_media_cmd_tag, m_media_cmd_opcode, m_media_cmd_nsid, m_media_cmd_slba,
                                          m_media_cmd_cdw12, m_media_cmd_cdw13, m_media_cmd_cdw14, m_media_cmd_cdw15,
                                          m_media_cmd_len}));

    // Quiet in reset
    a_reset_quiet: assert property (disable iff (1'b0) rst && $past(rst)
        |-> !(disp_ready || prp_cmd_req_valid || ttw_valid || ttr_req_valid || rej_valid || list_ar_valid
              || list_r_ready || m_media_cmd_valid || h2m_cmd_valid || media_acc_valid || prp_list_done
              || h2m_res_req_ready || m2h_res_req_ready || h2m_res_rsp_valid || m2h_res_rsp_valid));

    // Stopped walker starts nothing new
    a_stop_disp: assert property (ctl_stop |-> !disp_ready);
    a_stop_token: assert property (ctl_stop |-> !list_start && !plain_take && !list_ready_take);
    a_stop_media: assert property (ctl_stop && !m_media_cmd_valid |=> !m_media_cmd_valid);
    a_stop_rej: assert property (ctl_stop && !rej_valid |=> !rej_valid);
    a_stop_ar: assert property (ctl_stop && !list_ar_valid |=> !list_ar_valid);
    a_stop_lane: assert property (ctl_stop && !(prp_cmd_req_valid && prp_cmd_req_write)
        |=> !(prp_cmd_req_valid && prp_cmd_req_write));

    // One request in flight on each request port
    a_cmd_single: assert property (prp_cmd_req_valid |-> !cmd_out);
    a_ttr_single: assert property (ttr_req_valid |-> !ttr_out);

    // Resolution answers only an outstanding request
    a_h2m_rsp_owed: assert property (h2m_res_rsp_valid |-> h2m_out);
    a_m2h_rsp_owed: assert property (m2h_res_rsp_valid |-> m2h_out);
    a_rsp_one_port: assert property (!(h2m_res_rsp_valid && m2h_res_rsp_valid));

    // Resolved segments stay inside their host pages
    a_seg_shape: assert property (h2m_res_rsp_valid && !h2m_res_rsp_err
        |-> (h2m_res_rsp_len0 != 0)
            && ({1'b0, h2m_res_rsp_addr0[11:0]} + h2m_res_rsp_len0 <= 13'd4096)
            && (h2m_res_rsp_len0 + h2m_res_rsp_len1 <= 13'd4096)
            && ((h2m_res_rsp_len1 == 0) || (h2m_res_rsp_addr1[11:0] == 12'd0)));
    a_seg_err_empty: assert property (h2m_res_rsp_valid && h2m_res_rsp_err
        |-> (h2m_res_rsp_len0 == 0) && (h2m_res_rsp_len1 == 0));
    a_m2h_seg_shape: assert property (m2h_res_rsp_valid && !m2h_res_rsp_err
        |-> (m2h_res_rsp_len0 != 0)
            && ({1'b0, m2h_res_rsp_addr0[11:0]} + m2h_res_rsp_len0 <= 13'd4096)
            && (m2h_res_rsp_len0 + m2h_res_rsp_len1 <= 13'd4096)
            && ((m2h_res_rsp_len1 == 0) || (m2h_res_rsp_addr1[11:0] == 12'd0)));
    a_m2h_seg_err_empty: assert property (m2h_res_rsp_valid && m2h_res_rsp_err
        |-> (m2h_res_rsp_len0 == 0) && (m2h_res_rsp_len1 == 0));

    // Only the first and last chunks of a command are shorter than 4 KiB, and every chunk is whole sectors
    a_h2m_short_end: assert property (h2m_res_rsp_valid && !h2m_res_rsp_err && (h2m_res_rsp_len0 + h2m_res_rsp_len1 != 13'd4096)
        |-> h2m_res_rsp_last || (h2m_chunk == '0));
    a_m2h_short_end: assert property (m2h_res_rsp_valid && !m2h_res_rsp_err && (m2h_res_rsp_len0 + m2h_res_rsp_len1 != 13'd4096)
        |-> m2h_res_rsp_last || (m2h_chunk == '0));
    a_h2m_sectors: assert property (h2m_res_rsp_valid && !h2m_res_rsp_err
        |-> ((h2m_res_rsp_len0 + h2m_res_rsp_len1) & 13'h1FF) == 13'd0);
    a_m2h_sectors: assert property (m2h_res_rsp_valid && !m2h_res_rsp_err
        |-> ((m2h_res_rsp_len0 + m2h_res_rsp_len1) & 13'h1FF) == 13'd0);

    // List reads stay inside one page, eight beats at most
    a_ar_shape: assert property (list_ar_valid
        |-> (list_ar_addr[4:0] == 5'd0) && (list_ar_len <= 8'd7)
            && ({1'b0, list_ar_addr[11:0]} + ((list_ar_len + 13'd1) << 5) <= 13'd4096));
    a_r_expected: assert property (list_r_valid && list_r_ready |-> beats_expected > 0);
    a_r_last: assert property (list_r_valid && list_r_ready && burst_left.size() > 0
        |-> list_r_last == (burst_beat == burst_left[0]));
    a_beats_count: assert property (list_beats_out == beats_expected[4:0] && list_beats_out <= 5'd9);

    // The read channel waits only on a busy staging register
    a_r_wait_staging: assert property (live_reg && list_r_valid && !list_r_ready |-> list_stage_busy);

    // Slots have one owner each, and the free level is exact
    a_alloc_free: assert property (slot_alloc |-> !slot_busy[slot_alloc_idx]);
    a_owner_unique: assert property (owners_unique(slot_busy, slot_owner_flat));
    a_ttw_slot_owned: assert property (ttw_valid && ttw_slot_valid
        |-> slot_busy[ttw_slot] && (slot_owner_flat[ttw_slot*`RNV_TAG_W+:`RNV_TAG_W] == ttw_tag));
    a_slot_free_honest: assert property (prp_slot_free == !(&slot_busy));

    // Writes hold at most their share of the slots, and the flag the tracker sees is exact
    a_write_share: assert property ($countones(slot_busy & slot_write) <= `RNV_WRITE_SLOTS);
    a_write_ok_honest: assert property (prp_write_slot_ok
        == (!(&slot_busy) && ($countones(slot_busy & slot_write) < `RNV_WRITE_SLOTS)));

    // Statuses carry DNR except a list read error
    a_rej_dnr: assert property (rej_valid
        |-> (rej_status == `RNV_ST_DATA_XFER_ERR) || rej_status[`RNV_ST_DNR_BIT]);

    // Check stage output goes to exactly one place
    a_token_one_way: assert property (tok_valid |-> !(list_start && plain_take));
    a_token_kind: assert property (plain_take || list_start |-> tok_valid && !tok_reject);

    // The issue stage alternates, so neither path waits behind the other for more than one issue
    logic [1:0] plain_passes;
    logic [1:0] list_passes;
    always_ff @(posedge clk) begin
        if (rst || ctl_clear || !list_ready_valid || list_ready_take) plain_passes <= 2'd0;
        else if (plain_take) plain_passes <= plain_passes + 2'd1;
        if (rst || ctl_clear || !plain_valid || plain_take) list_passes <= 2'd0;
        else if (list_ready_take) list_passes <= list_passes + 2'd1;
    end
    a_list_not_starved: assert property (plain_passes <= 2'd1);
    a_plain_not_starved: assert property (list_passes <= 2'd1);

    // Likewise a list failure waits behind at most one check stage rejection
    logic [1:0] rej_passes;
    always_ff @(posedge clk) begin
        if (rst || ctl_clear || !list_fail_valid) rej_passes <= 2'd0;
        else if (rej_valid && rej_ready && !rej_src_reg) rej_passes <= rej_passes + 2'd1;
    end
    a_list_fail_not_starved: assert property (rej_passes <= 2'd1);

    // Listed commands: one at a time, each answered once by prp_list_done
    logic                  listed_out;
    logic [`RNV_TAG_W-1:0] listed_tag;
    logic                  listed_left;
    always_ff @(posedge clk) begin
        if (rst || ctl_clear) begin
            listed_out  <= 1'b0;
            listed_left <= 1'b0;
        end else begin
            if (disp_valid && disp_ready && disp_class != `RNV_CLASS_PLAIN) begin
                listed_out  <= 1'b1;
                listed_tag  <= disp_tag;
                listed_left <= 1'b0;
            end else if (prp_list_done) begin
                listed_out <= 1'b0;
            end
            if (listed_out && ((m_media_cmd_valid && m_media_cmd_ready && m_media_cmd_tag == listed_tag)
                               || (rej_valid && rej_ready && rej_tag == listed_tag))) begin
                listed_left <= 1'b1;
            end
        end
    end
    a_listed_one: assert property (disp_valid && disp_ready && disp_class != `RNV_CLASS_PLAIN
        |-> !listed_out && list_idle);
    a_list_done_owed: assert property (prp_list_done |-> listed_out && listed_left);
    a_list_done_prompt: assert property (listed_out && listed_left |-> prp_list_done);
    a_list_holder_free: assert property (tok_valid && !tok_reject && tok_list |-> list_idle);

    // Lane writes only for the short list on the list path, to its own lanes
    a_lane_owner: assert property (prp_cmd_req_valid && prp_cmd_req_write
        |-> !list_idle && !list_slot_valid && (prp_cmd_req_addr[`RNV_TAG_W:1] == list_tag) && listed_out
            && (listed_tag == list_tag));
    a_lane_place: assert property (prp_cmd_req_valid && prp_cmd_req_write
        |-> (prp_cmd_req_addr[0] && prp_cmd_req_lane == 2'd0)
            || (!prp_cmd_req_addr[0] && (prp_cmd_req_lane == 2'd1 || prp_cmd_req_lane == 2'd2)));
    a_lane_page: assert property (prp_cmd_req_valid && prp_cmd_req_write |-> prp_cmd_req_wdata[11:0] == 12'd0);

    // No media command before its tag table write, whose Write flag matches
    logic [`RNV_NUM_TAGS-1:0] tt_written;
    logic [`RNV_NUM_TAGS-1:0] tt_write;
    always_ff @(posedge clk) begin
        if (rst || ctl_clear) begin
            tt_written <= '0;
        end else begin
            if (disp_valid && disp_ready) tt_written[disp_tag] <= 1'b0;
            if (ttw_valid && ttw_ready) begin
                tt_written[ttw_tag] <= 1'b1;
                tt_write[ttw_tag]   <= ttw_write;
            end
        end
    end
    a_media_after_ttw: assert property (m_media_cmd_valid |-> tt_written[m_media_cmd_tag]);
    a_ttw_write_flag: assert property (m_media_cmd_valid
        |-> tt_write[m_media_cmd_tag] == (m_media_cmd_opcode == `RNV_OPC_WRITE));

    // Write start and media accept follow the media handshake exactly
    a_h2m_cmd: assert property (h2m_cmd_valid == (m_media_cmd_valid && m_media_cmd_ready
                                                  && m_media_cmd_opcode == `RNV_OPC_WRITE));
    a_h2m_cmd_tag: assert property (h2m_cmd_valid |-> h2m_cmd_tag == m_media_cmd_tag);
    a_media_acc: assert property (media_acc_valid == (m_media_cmd_valid && m_media_cmd_ready));
    a_media_acc_tag: assert property (media_acc_valid |-> media_acc_tag == m_media_cmd_tag);
    a_media_opcode: assert property (m_media_cmd_valid |-> m_media_cmd_opcode <= `RNV_OPC_READ);

    function automatic bit owners_unique(input logic [`RNV_NUM_SLOTS-1:0] busy,
                                         input logic [`RNV_NUM_SLOTS*`RNV_TAG_W-1:0] owners);
        for (int i = 0; i < `RNV_NUM_SLOTS; i++) begin
            for (int j = i + 1; j < `RNV_NUM_SLOTS; j++) begin
                if (busy[i] && busy[j] && owners[i*`RNV_TAG_W+:`RNV_TAG_W] == owners[j*`RNV_TAG_W+:`RNV_TAG_W]) begin
                    return 1'b0;
                end
            end
        end
        return 1'b1;
    endfunction

endmodule

bind rnv_prp rnv_prp_checker u_checker (.*);
