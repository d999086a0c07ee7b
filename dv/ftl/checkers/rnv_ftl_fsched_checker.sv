// FTL flash scheduler checker
`include "rnv_ftl_defs.vh"

module rnv_ftl_fsched_checker (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 m_flash_cmd_valid,
    input logic                                 m_flash_cmd_ready,
    input logic [      `RNV_FTL_OP_ID_W-1:0]    m_flash_cmd_id,
    input logic [        `RNV_FTL_FOP_W-1:0]    m_flash_cmd_op,
    input logic [        `RNV_FTL_DIE_W-1:0]    m_flash_cmd_die,
    input logic [         `RNV_FTL_SB_W-1:0]    m_flash_cmd_block,
    input logic [       `RNV_FTL_PAGE_W-1:0]    m_flash_cmd_page,
    input logic [`RNV_FTL_UNITS_PER_PAGE-1:0]   m_flash_cmd_units,
    input logic                                 m_axis_fprog_tvalid,
    input logic                                 m_axis_fprog_tready,
    input logic [       `RNV_FTL_DATA_W-1:0]    m_axis_fprog_tdata,
    input logic [      `RNV_FTL_OP_ID_W-1:0]    m_axis_fprog_tid,
    input logic [       `RNV_FTL_UNIT_W-1:0]    m_axis_fprog_tdest,
    input logic [  `RNV_FTL_FPROG_USER_W-1:0]   m_axis_fprog_tuser,
    input logic                                 m_axis_fprog_tlast,
    input logic                                 s_axis_fread_tvalid,
    input logic                                 s_axis_fread_tready,
    input logic [      `RNV_FTL_OP_ID_W-1:0]    s_axis_fread_tid,
    input logic                                 s_axis_fread_tlast,
    input logic                                 s_flash_done_valid,
    input logic                                 s_flash_done_ready,
    input logic [      `RNV_FTL_OP_ID_W-1:0]    s_flash_done_id,
    input logic                                 hrd_req_ready,
    input logic                                 mrd_req_ready,
    input logic                                 gop_req_ready,
    input logic                                 pg_req_ready,
    input logic                                 hrd_rsp_valid,
    input logic                                 mrd_rsp_valid,
    input logic                                 gop_rsp_valid,
    input logic                                 gop_done_valid,
    input logic                                 pg_done_valid,
    input logic                                 fbw_valid,
    input logic                                 fbw_ready,
    input logic [       `RNV_FTL_SLOT_W-1:0]    fbw_slot,
    input logic [       `RNV_FTL_BEAT_W-1:0]    fbw_beat,
    input logic [       `RNV_FTL_DATA_W-1:0]    fbw_data,
    input logic                                 fbr_req_valid,
    input logic                                 fbr_req_ready,
    input logic [       `RNV_FTL_SLOT_W-1:0]    fbr_req_slot,
    input logic [       `RNV_FTL_BEAT_W-1:0]    fbr_req_beat,
    input logic                                 meta_rd_valid,
    input logic                                 fsched_idle,
    input logic [      `RNV_FTL_NUM_OPS-1:0]    op_valid_reg,
    input logic [      `RNV_FTL_NUM_OPS-1:0]    op_issued_reg,
    input logic                                 pick_pending_reg,
    input logic                                 cmdq_in_ready,
    input logic                                 accept,
    input logic [      `RNV_FTL_OP_ID_W-1:0]    free_id,
    input logic                                 pick_fire,
    input logic [      `RNV_FTL_OP_ID_W-1:0]    pick_id,
    input logic [                       3:0]    prog_wait_reg
);

    localparam NUM_OPS = `RNV_FTL_NUM_OPS;
    localparam NUM_DIES = `RNV_FTL_NUM_DIES;
    localparam [`RNV_FTL_BEAT_W-1:0] LAST_BEAT = {`RNV_FTL_BEAT_W{1'b1}};

    wire cmd_take = m_flash_cmd_valid && m_flash_cmd_ready;
    wire done_take = s_flash_done_valid && s_flash_done_ready;
    wire prog_take = m_axis_fprog_tvalid && m_axis_fprog_tready;
    wire read_take = s_axis_fread_tvalid && s_axis_fread_tready;

    // Operations at the back end, from command to done
    logic [NUM_OPS-1:0] in_use;
    logic [`RNV_FTL_DIE_W-1:0] use_die[NUM_OPS];
    logic [`RNV_FTL_FOP_W-1:0] use_op[NUM_OPS];
    logic [`RNV_FTL_SB_W-1:0] use_block[NUM_OPS];
    int die_use[NUM_DIES];

    // Programs waiting for their data, in command order
    logic [`RNV_FTL_OP_ID_W-1:0] prog_order[$];
    logic [NUM_OPS-1:0] data_owed;
    int prog_unit;
    int prog_beat;
    int read_beat;

    always_comb begin
        for (int d = 0; d < NUM_DIES; d++) begin
            die_use[d] = 0;
        end
        for (int i = 0; i < NUM_OPS; i++) begin
            if (in_use[i]) begin
                die_use[use_die[i]] = die_use[use_die[i]] + 1;
            end
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            in_use <= '0;
            data_owed <= '0;
            prog_order.delete();
            prog_unit <= 0;
            prog_beat <= 0;
            read_beat <= 0;
        end else begin
            if (done_take) begin
                in_use[s_flash_done_id] <= 1'b0;
            end
            if (cmd_take) begin
                in_use[m_flash_cmd_id] <= 1'b1;
                use_die[m_flash_cmd_id] <= m_flash_cmd_die;
                use_op[m_flash_cmd_id] <= m_flash_cmd_op;
                use_block[m_flash_cmd_id] <= m_flash_cmd_block;
                if (m_flash_cmd_op == `RNV_FTL_FOP_PROGRAM) begin
                    prog_order.push_back(m_flash_cmd_id);
                    data_owed[m_flash_cmd_id] <= 1'b1;
                end
            end
            if (prog_take) begin
                a_prog_order : assert (prog_order.size() != 0 && m_axis_fprog_tid == prog_order[0]);
                a_prog_unit : assert (int'(m_axis_fprog_tdest) == prog_unit);
                a_prog_last : assert (m_axis_fprog_tlast == (prog_beat == 127));
                if (m_axis_fprog_tlast) begin
                    prog_beat <= 0;
                    prog_unit <= (prog_unit + 1) % 4;
                    if (prog_unit == 3 && prog_order.size() != 0) begin
                        data_owed[prog_order[0]] <= 1'b0;
                        void'(prog_order.pop_front());
                    end
                end else begin
                    prog_beat <= prog_beat + 1;
                end
            end
            if (read_take) begin
                read_beat <= s_axis_fread_tlast ? 0 : read_beat + 1;
            end
        end
    end

    // Nothing is taken or offered in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst |-> !m_flash_cmd_valid && !m_axis_fprog_tvalid && !s_axis_fread_tready
        && !s_flash_done_ready && !hrd_req_ready && !mrd_req_ready && !gop_req_ready && !pg_req_ready
        && !hrd_rsp_valid && !mrd_rsp_valid && !gop_rsp_valid && !gop_done_valid && !pg_done_valid
        && !fbw_valid && !fbr_req_valid && !meta_rd_valid);

    // Valid outputs hold with their payload until taken
    a_cmd_hold :
    assert property (@(posedge clk) disable iff (rst) m_flash_cmd_valid && !m_flash_cmd_ready |=>
        m_flash_cmd_valid && $stable({m_flash_cmd_id, m_flash_cmd_op, m_flash_cmd_die, m_flash_cmd_block,
                                      m_flash_cmd_page, m_flash_cmd_units}));

    a_prog_hold :
    assert property (@(posedge clk) disable iff (rst) m_axis_fprog_tvalid && !m_axis_fprog_tready |=>
        m_axis_fprog_tvalid && $stable({m_axis_fprog_tdata, m_axis_fprog_tid, m_axis_fprog_tdest,
                                        m_axis_fprog_tuser, m_axis_fprog_tlast}));

    a_fbw_hold :
    assert property (@(posedge clk) disable iff (rst) fbw_valid && !fbw_ready |=>
        fbw_valid && $stable({fbw_slot, fbw_beat, fbw_data}));

    a_fbr_hold :
    assert property (@(posedge clk) disable iff (rst) fbr_req_valid && !fbr_req_ready |=>
        fbr_req_valid && $stable({fbr_req_slot, fbr_req_beat}));

    // An id is used once at a time, at most two a die
    a_id_free :
    assert property (@(posedge clk) disable iff (rst) cmd_take |-> !in_use[m_flash_cmd_id]);

    a_done_in_use :
    assert property (@(posedge clk) disable iff (rst) done_take |-> in_use[s_flash_done_id]);

    a_die_limit :
    assert property (@(posedge clk) disable iff (rst)
        cmd_take |-> die_use[m_flash_cmd_die] < `RNV_FTL_DIE_OPS);

    // An erase goes to a die with nothing else in use
    a_erase_alone :
    assert property (@(posedge clk) disable iff (rst)
        cmd_take && m_flash_cmd_op == `RNV_FTL_FOP_ERASE |-> die_use[m_flash_cmd_die] == 0);

    a_erase_fields :
    assert property (@(posedge clk) disable iff (rst)
        m_flash_cmd_valid && m_flash_cmd_op == `RNV_FTL_FOP_ERASE |-> m_flash_cmd_page == '0 && m_flash_cmd_units == '0);

    a_prog_units :
    assert property (@(posedge clk) disable iff (rst)
        m_flash_cmd_valid && m_flash_cmd_op == `RNV_FTL_FOP_PROGRAM |-> m_flash_cmd_units == '1);

    // Program data follows its command; a program ends after its data
    a_prog_after_cmd :
    assert property (@(posedge clk) disable iff (rst) m_axis_fprog_tvalid |-> in_use[m_axis_fprog_tid]);

    a_prog_done_after_data :
    assert property (@(posedge clk) disable iff (rst)
        done_take |-> !data_owed[s_flash_done_id]);

    // Read data belongs to a read in use and keeps the packet length
    a_read_in_use :
    assert property (@(posedge clk) disable iff (rst)
        read_take |-> in_use[s_axis_fread_tid] && use_op[s_axis_fread_tid] == `RNV_FTL_FOP_READ);

    a_read_length :
    assert property (@(posedge clk) disable iff (rst) read_take |-> s_axis_fread_tlast == (read_beat == 127));

    // Table bookkeeping
    a_issued_valid :
    assert property (@(posedge clk) disable iff (rst) (op_issued_reg & ~op_valid_reg) == '0);

    a_accept_free :
    assert property (@(posedge clk) disable iff (rst) accept |-> !op_valid_reg[free_id]);

    a_pick_ready :
    assert property (@(posedge clk) disable iff (rst)
        pick_fire |-> op_valid_reg[pick_id] && !op_issued_reg[pick_id]);

    a_cmdq_room :
    assert property (@(posedge clk) disable iff (rst) pick_pending_reg |-> cmdq_in_ready);

    a_prog_wait :
    assert property (@(posedge clk) disable iff (rst) prog_wait_reg <= 4'd8);

    a_idle :
    assert property (@(posedge clk) disable iff (rst) fsched_idle |-> in_use == '0);

    // One unit response a cycle
    a_one_rsp :
    assert property (@(posedge clk) disable iff (rst) $onehot0({hrd_rsp_valid, mrd_rsp_valid, gop_rsp_valid}));

    a_fbw_beat :
    assert property (@(posedge clk) disable iff (rst) fbw_valid |-> fbw_beat <= LAST_BEAT);

endmodule

module rnv_ftl_fsched_prog_checker (
    input logic                            clk,
    input logic                            rst,
    input logic                            fbr_req_valid,
    input logic                            fbr_req_ready,
    input logic                            fbr_rsp_valid,
    input logic                            s2_valid_reg,
    input logic                            s2_zero_reg,
    input logic                            order_in_ready,
    input logic                            prog_push,
    input logic                            queue_in_ready,
    input logic [                   2:0]   queue_count,
    input logic                            s1_valid_reg
);

    // Each real beat meets its buffer data, and the queue never overflows
    a_rsp_align :
    assert property (@(posedge clk) disable iff (rst) s2_valid_reg && !s2_zero_reg |-> fbr_rsp_valid);

    a_rsp_expected :
    assert property (@(posedge clk) disable iff (rst) fbr_rsp_valid |-> s2_valid_reg && !s2_zero_reg);

    a_queue_room :
    assert property (@(posedge clk) disable iff (rst) s2_valid_reg |-> queue_in_ready);

    a_queue_held :
    assert property (@(posedge clk) disable iff (rst) int'(queue_count) + s1_valid_reg + s2_valid_reg <= 4);

    a_order_room :
    assert property (@(posedge clk) disable iff (rst) prog_push |-> order_in_ready);

endmodule

bind rnv_ftl_fsched rnv_ftl_fsched_checker u_checker (.*);
bind rnv_ftl_fsched_prog rnv_ftl_fsched_prog_checker u_checker (.*);
