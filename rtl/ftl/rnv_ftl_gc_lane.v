// Relocation of one victim unit
`include "rnv_ftl_defs.vh"

module rnv_ftl_gc_lane (
    input wire clk,
    input wire rst,

    // Unit position and slot
    input  wire [ `RNV_FTL_PPN_W-1:0] unit_ppn,
    input  wire                       map_fatal,
    input  wire                       assign_valid,
    input  wire [`RNV_FTL_SLOT_W-1:0] assign_slot,
    input  wire                       read_issue,
    input  wire                       abandon,
    output wire                       lane_idle,
    output wire                       lane_ready,
    output wire                       lane_read,
    output wire                       lane_cas,
    output wire [`RNV_FTL_SLOT_W-1:0] slot,

    // Read data of the unit, whose sequence number is not needed
    input wire                       rsp_hit,
    input wire [ `RNV_FTL_RST_W-1:0] rsp_dstat,
    input wire [ `RNV_FTL_RST_W-1:0] rsp_mstat,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RNV_FTL_META_W-1:0] rsp_meta,
    /* verilator lint_on UNUSEDSIGNAL */

    // Map operation
    output wire                        gm_req,
    output wire [  `RNV_FTL_MOP_W-1:0] gm_op,
    output wire [  `RNV_FTL_LPN_W-1:0] gm_lpn,
    output wire [`RNV_FTL_ENTRY_W-1:0] gm_new,
    input  wire                        gm_grant,
    input  wire                        gm_rsp_hit,
    input  wire [`RNV_FTL_ENTRY_W-1:0] gm_rsp_old,
    input  wire                        gm_rsp_ok,

    // GC-stream position
    output wire                      gp_req,
    output wire [              31:0] gp_name,
    input  wire                      gp_grant,
    input  wire                      gp_rsp_hit,
    input  wire [`RNV_FTL_PPN_W-1:0] gp_rsp_ppn,

    // Map-unit relocation
    output wire                      gseg_req,
    output wire [`RNV_FTL_SEG_W-1:0] gseg_seg,
    output wire                      gseg_lost,
    input  wire                      gseg_grant,
    input  wire                      gseg_rsp_hit,
    input  wire                      gseg_rsp_taken,

    // Slot release and events
    output wire                            rel_req,
    input  wire                            rel_grant,
    output wire                            evt_req,
    output wire [      `RNV_FTL_EVT_W-1:0] evt_type,
    output wire [`RNV_FTL_EVT_VALUE_W-1:0] evt_value,
    input  wire                            evt_grant
);

    localparam LPN_W = `RNV_FTL_LPN_W;
    localparam PPN_W = `RNV_FTL_PPN_W;

    localparam [3:0] L_IDLE = 4'd0;
    localparam [3:0] L_READY = 4'd1;
    localparam [3:0] L_READ = 4'd2;
    localparam [3:0] L_LOOK = 4'd3;
    localparam [3:0] L_LOOK_W = 4'd4;
    localparam [3:0] L_GP = 4'd5;
    localparam [3:0] L_GP_W = 4'd6;
    localparam [3:0] L_CAS = 4'd7;
    localparam [3:0] L_CAS_W = 4'd8;
    localparam [3:0] L_UCAS = 4'd9;
    localparam [3:0] L_UCAS_W = 4'd10;
    localparam [3:0] L_GSEG = 4'd11;
    localparam [3:0] L_GSEG_W = 4'd12;
    localparam [3:0] L_EVT = 4'd13;
    localparam [3:0] L_REL = 4'd14;

    reg [3:0] state_reg;
    reg [`RNV_FTL_SLOT_W-1:0] slot_reg;
    reg [LPN_W-1:0] name_reg;
    reg [PPN_W-1:0] new_ppn_reg;
    reg uncorr_reg;
    reg meta_lost_reg;

    // Classify the unit read
    wire [`RNV_FTL_KIND_W-1:0] kind = rsp_meta[`RNV_FTL_META_KIND];
    wire meta_bad = (rsp_mstat == `RNV_FTL_RST_UNCORR);
    wire meta_good = (rsp_mstat == `RNV_FTL_RST_CLEAN) || (rsp_mstat == `RNV_FTL_RST_CORRECTED);
    wire data_bad = (rsp_dstat == `RNV_FTL_RST_UNCORR) || (rsp_dstat == `RNV_FTL_RST_ERASED);
    wire is_data = meta_good && (kind == `RNV_FTL_KIND_DATA);
    wire is_map = meta_good && (kind == `RNV_FTL_KIND_MAP);

    // The entry still names this unit
    wire [`RNV_FTL_ENTRY_W-1:0] own_entry = {{(`RNV_FTL_ENTRY_W - PPN_W) {1'b0}}, unit_ppn};
    wire still_mapped = !map_fatal && (gm_rsp_old == own_entry);

    always @(posedge clk) begin
        if (rst) begin
            state_reg     <= L_IDLE;
            uncorr_reg    <= 1'b0;
            meta_lost_reg <= 1'b0;
        end else begin
            case (state_reg)
                L_IDLE: begin
                    if (assign_valid) begin
                        slot_reg  <= assign_slot;
                        state_reg <= L_READY;
                    end
                end

                L_READY: begin
                    if (abandon) begin
                        state_reg <= L_REL;
                    end else if (read_issue) begin
                        state_reg <= L_READ;
                    end
                end

                L_READ: begin
                    if (rsp_hit) begin
                        name_reg      <= rsp_meta[LPN_W-1:0];
                        uncorr_reg    <= data_bad;
                        meta_lost_reg <= meta_bad;
                        if (meta_bad) begin
                            state_reg <= L_EVT;
                        end else if (is_data) begin
                            state_reg <= L_LOOK;
                        end else if (is_map) begin
                            state_reg <= L_GSEG;
                        end else begin
                            state_reg <= L_REL;
                        end
                    end
                end

                L_LOOK: begin
                    if (gm_grant) begin
                        state_reg <= L_LOOK_W;
                    end
                end

                L_LOOK_W: begin
                    if (gm_rsp_hit) begin
                        if (!still_mapped) begin
                            state_reg <= L_REL;
                        end else if (uncorr_reg) begin
                            state_reg <= L_UCAS;
                        end else begin
                            state_reg <= L_GP;
                        end
                    end
                end

                L_GP: begin
                    if (gp_grant) begin
                        state_reg <= L_GP_W;
                    end
                end

                L_GP_W: begin
                    if (gp_rsp_hit) begin
                        new_ppn_reg <= gp_rsp_ppn;
                        state_reg   <= L_CAS;
                    end
                end

                L_CAS: begin
                    if (gm_grant) begin
                        state_reg <= L_CAS_W;
                    end
                end

                // The position is decided by the answer, and the slot now belongs to the allocator.
                L_CAS_W: begin
                    if (gm_rsp_hit) begin
                        state_reg <= L_IDLE;
                    end
                end

                L_UCAS: begin
                    if (gm_grant) begin
                        state_reg <= L_UCAS_W;
                    end
                end

                L_UCAS_W: begin
                    if (gm_rsp_hit) begin
                        state_reg <= (gm_rsp_ok && !map_fatal) ? L_EVT : L_REL;
                    end
                end

                L_GSEG: begin
                    if (gseg_grant) begin
                        state_reg <= L_GSEG_W;
                    end
                end

                L_GSEG_W: begin
                    if (gseg_rsp_hit) begin
                        state_reg <= gseg_rsp_taken ? L_IDLE : L_REL;
                    end
                end

                L_EVT: begin
                    if (evt_grant) begin
                        state_reg <= L_REL;
                    end
                end

                L_REL: begin
                    if (rel_grant) begin
                        state_reg <= L_IDLE;
                    end
                end

                default: begin
                    state_reg <= L_IDLE;
                end
            endcase
        end
    end

    assign lane_idle = (state_reg == L_IDLE);
    assign lane_ready = (state_reg == L_READY);
    assign lane_read = (state_reg == L_READ);
    assign lane_cas = (state_reg == L_CAS_W);
    assign slot = slot_reg;

    assign gm_req = (state_reg == L_LOOK) || (state_reg == L_CAS) || (state_reg == L_UCAS);
    assign gm_op = (state_reg == L_LOOK) ? `RNV_FTL_MOP_LOOKUP : `RNV_FTL_MOP_CAS;
    assign gm_lpn = name_reg;
    assign gm_new = (state_reg == L_UCAS) ? `RNV_FTL_UNCORRECTABLE : {{(`RNV_FTL_ENTRY_W - PPN_W) {1'b0}}, new_ppn_reg};

    assign gp_req = (state_reg == L_GP);
    assign gp_name = {{(32 - LPN_W) {1'b0}}, name_reg};

    assign gseg_req = (state_reg == L_GSEG);
    assign gseg_seg = name_reg[`RNV_FTL_SEG_W-1:0];
    assign gseg_lost = uncorr_reg;

    assign rel_req = (state_reg == L_REL);
    assign evt_req = (state_reg == L_EVT);
    assign evt_type = meta_lost_reg ? `RNV_FTL_EVT_META_LOST : `RNV_FTL_EVT_GC_UNCORR;
    assign evt_value = meta_lost_reg ? {{(`RNV_FTL_EVT_VALUE_W - PPN_W) {1'b0}}, unit_ppn} :
        {{(`RNV_FTL_EVT_VALUE_W - LPN_W) {1'b0}}, name_reg};

endmodule
