// FTL flash scheduler read data
`include "rnv_ftl_defs.vh"

module rnv_ftl_fsched_read (
    input wire clk,
    input wire rst,

    // Read data from the back end
    input  wire                             s_axis_fread_tvalid,
    output wire                             s_axis_fread_tready,
    input  wire [      `RNV_FTL_DATA_W-1:0] s_axis_fread_tdata,
    input  wire [     `RNV_FTL_OP_ID_W-1:0] s_axis_fread_tid,
    input  wire [      `RNV_FTL_UNIT_W-1:0] s_axis_fread_tdest,
    input  wire [`RNV_FTL_FREAD_USER_W-1:0] s_axis_fread_tuser,
    input  wire                             s_axis_fread_tlast,

    // Payload lookup of the packet's operation
    output wire                                               look_req,
    output wire [                       `RNV_FTL_OP_ID_W-1:0] look_id,
    input  wire                                               look_grant,
    input  wire                                               look_valid,
    input  wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] look_slots,
    input  wire [                `RNV_FTL_SECTS_PER_UNIT-1:0] look_sectors,
    input  wire [                                        1:0] look_port,

    // Slot writes
    output wire                       fbw_valid,
    input  wire                       fbw_ready,
    output wire [`RNV_FTL_SLOT_W-1:0] fbw_slot,
    output wire [`RNV_FTL_BEAT_W-1:0] fbw_beat,
    output wire [`RNV_FTL_DATA_W-1:0] fbw_data,

    // Unit responses
    output wire                       hrd_rsp_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] hrd_rsp_slot,
    output wire [ `RNV_FTL_RST_W-1:0] hrd_rsp_dstat,
    output wire                       mrd_rsp_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] mrd_rsp_slot,
    output wire [ `RNV_FTL_RST_W-1:0] mrd_rsp_dstat,
    output wire [ `RNV_FTL_RST_W-1:0] mrd_rsp_mstat,
    output wire [`RNV_FTL_META_W-1:0] mrd_rsp_meta,
    output wire                       gop_rsp_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] gop_rsp_slot,
    output wire [ `RNV_FTL_RST_W-1:0] gop_rsp_dstat,
    output wire [ `RNV_FTL_RST_W-1:0] gop_rsp_mstat,
    output wire [`RNV_FTL_META_W-1:0] gop_rsp_meta
);

    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam BEAT_W = `RNV_FTL_BEAT_W;
    localparam DATA_W = `RNV_FTL_DATA_W;
    localparam SECTS = `RNV_FTL_SECTS_PER_UNIT;
    localparam SECT_LSB = BEAT_W - `RNV_FTL_SECT_W;
    localparam RST_W = `RNV_FTL_RST_W;
    localparam META_W = `RNV_FTL_META_W;
    localparam [1:0] PORT_HRD = 2'd0;
    localparam [1:0] PORT_MRD = 2'd1;

    reg live_reg;
    wire live = live_reg && !rst;
    reg look_wait_reg;
    reg route_valid_reg;
    reg [SLOT_W-1:0] route_slot_reg;
    reg [SECTS-1:0] route_sectors_reg;
    reg [1:0] route_port_reg;
    reg [BEAT_W-1:0] count_reg;
    reg [`RNV_FTL_UNIT_W-1:0] dest_reg;

    reg beat_valid_reg;
    reg beat_write_reg;
    reg beat_last_reg;
    reg [SLOT_W-1:0] beat_slot_reg;
    reg [BEAT_W-1:0] beat_index_reg;
    reg [DATA_W-1:0] beat_data_reg;

    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Pick the slot of the packet's unit
    reg [SLOT_W-1:0] dest_slot;

    always @(*) begin
        case (dest_reg)
            2'd0: dest_slot = look_slots[0*SLOT_W+:SLOT_W];
            2'd1: dest_slot = look_slots[1*SLOT_W+:SLOT_W];
            2'd2: dest_slot = look_slots[2*SLOT_W+:SLOT_W];
            default: dest_slot = look_slots[3*SLOT_W+:SLOT_W];
        endcase
    end

    // Look the operation up at the first beat of each packet
    assign look_req = live && s_axis_fread_tvalid && !route_valid_reg && !look_wait_reg;
    assign look_id  = s_axis_fread_tid;

    wire beat_leave = beat_valid_reg && (!beat_write_reg || fbw_ready);
    assign s_axis_fread_tready = live && route_valid_reg && (!beat_valid_reg || beat_leave);
    wire take = s_axis_fread_tvalid && s_axis_fread_tready;

    always @(posedge clk) begin
        if (rst) begin
            look_wait_reg <= 1'b0;
            route_valid_reg <= 1'b0;
            count_reg <= {BEAT_W{1'b0}};
        end else begin
            look_wait_reg <= look_grant;
            if (look_valid) begin
                route_valid_reg <= 1'b1;
            end else if (take && s_axis_fread_tlast) begin
                route_valid_reg <= 1'b0;
            end
            if (take) begin
                count_reg <= s_axis_fread_tlast ? {BEAT_W{1'b0}} : count_reg + 1'b1;
            end
        end
        if (look_grant) begin
            dest_reg <= s_axis_fread_tdest;
        end
        if (look_valid) begin
            route_slot_reg <= dest_slot;
            route_sectors_reg <= look_sectors;
            route_port_reg <= look_port;
        end
    end

    // Hold one beat for the buffer write
    always @(posedge clk) begin
        if (rst) begin
            beat_valid_reg <= 1'b0;
        end else if (take) begin
            beat_valid_reg <= 1'b1;
        end else if (beat_leave) begin
            beat_valid_reg <= 1'b0;
        end
        if (take) begin
            beat_write_reg <= route_sectors_reg[count_reg[BEAT_W-1:SECT_LSB]];
            beat_last_reg  <= s_axis_fread_tlast;
            beat_slot_reg  <= route_slot_reg;
            beat_index_reg <= count_reg;
            beat_data_reg  <= s_axis_fread_tdata;
        end
    end

    assign fbw_valid = beat_valid_reg && beat_write_reg && !rst;
    assign fbw_slot  = beat_slot_reg;
    assign fbw_beat  = beat_index_reg;
    assign fbw_data  = beat_data_reg;

    // Answer each unit once its last beat is in the slot
    reg rsp_valid_reg;
    reg [1:0] rsp_port_reg;
    reg [SLOT_W-1:0] rsp_slot_reg;
    reg [RST_W-1:0] rsp_dstat_reg;
    reg [RST_W-1:0] rsp_mstat_reg;
    reg [META_W-1:0] rsp_meta_reg;

    always @(posedge clk) begin
        if (rst) begin
            rsp_valid_reg <= 1'b0;
        end else begin
            rsp_valid_reg <= beat_leave && beat_last_reg;
        end
        if (take && s_axis_fread_tlast) begin
            rsp_port_reg  <= route_port_reg;
            rsp_slot_reg  <= route_slot_reg;
            rsp_dstat_reg <= s_axis_fread_tuser[`RNV_FTL_FREAD_DSTAT];
            rsp_mstat_reg <= s_axis_fread_tuser[`RNV_FTL_FREAD_MSTAT];
            rsp_meta_reg  <= s_axis_fread_tuser[`RNV_FTL_FREAD_META];
        end
    end

    assign hrd_rsp_valid = !rst && rsp_valid_reg && (rsp_port_reg == PORT_HRD);
    assign hrd_rsp_slot = rsp_slot_reg;
    assign hrd_rsp_dstat = rsp_dstat_reg;
    assign mrd_rsp_valid = !rst && rsp_valid_reg && (rsp_port_reg == PORT_MRD);
    assign mrd_rsp_slot = rsp_slot_reg;
    assign mrd_rsp_dstat = rsp_dstat_reg;
    assign mrd_rsp_mstat = rsp_mstat_reg;
    assign mrd_rsp_meta = rsp_meta_reg;
    assign gop_rsp_valid = !rst && rsp_valid_reg && (rsp_port_reg != PORT_HRD) && (rsp_port_reg != PORT_MRD);
    assign gop_rsp_slot = rsp_slot_reg;
    assign gop_rsp_dstat = rsp_dstat_reg;
    assign gop_rsp_mstat = rsp_mstat_reg;
    assign gop_rsp_meta = rsp_meta_reg;

endmodule
