// Map engine bulk mover
`include "rnv_ftl_defs.vh"

module rnv_ftl_map_bulk (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              fatal,
    input  wire                              start_valid,
    output wire                              start_ready,
    input  wire                              start_to_mem,
    input  wire                              start_fill,
    input  wire [ `RNV_FTL_MAP_PAGE_W-1:0]   start_page,
    input  wire [     `RNV_FTL_SLOT_W-1:0]   start_slot,
    input  wire [ `RNV_FTL_MAP_DATA_W-1:0]   start_data,
    output wire                              done_valid,
    output wire                              busy,
    output wire                              ar_valid,
    input  wire                              ar_take,
    output wire [ `RNV_FTL_MAP_ADDR_W-1:0]   ar_addr,
    input  wire                              r_beat,
    input  wire [ `RNV_FTL_MAP_DATA_W-1:0]   r_data,
    output wire                              r_room,
    output wire                              aw_valid,
    input  wire                              aw_take,
    output wire [ `RNV_FTL_MAP_ADDR_W-1:0]   aw_addr,
    output wire                              w_valid,
    input  wire                              w_take,
    output wire [ `RNV_FTL_MAP_DATA_W-1:0]   w_data,
    output wire                              w_last,
    output wire                              w_owed,
    input  wire                              b_beat,
    output wire                              mbuf_req_valid,
    input  wire                              mbuf_req_ready,
    output wire                              mbuf_req_write,
    output wire [     `RNV_FTL_SLOT_W-1:0]   mbuf_req_slot,
    output wire [     `RNV_FTL_BEAT_W-1:0]   mbuf_req_beat,
    output wire [     `RNV_FTL_DATA_W-1:0]   mbuf_req_data,
    input  wire                              mbuf_rsp_valid,
    input  wire [     `RNV_FTL_DATA_W-1:0]   mbuf_rsp_data
);

    localparam DATA_W      = `RNV_FTL_MAP_DATA_W;
    localparam BURSTS      = 8;
    localparam BURST_W     = 4;
    localparam BEATS_W     = 10;
    localparam WORDS       = 4;
    localparam WORD_CNT_W  = 3;
    localparam BURST_LSB   = 9;
    localparam [BURST_W-1:0] ALL_BURSTS = BURSTS;
    localparam [WORD_CNT_W-1:0] FULL_PACK = WORDS;

    // Move state
    reg                            active_reg;
    reg                            to_mem_reg;
    reg                            fill_reg;
    reg [`RNV_FTL_MAP_PAGE_W-1:0]  page_reg;
    reg [    `RNV_FTL_SLOT_W-1:0]  slot_reg;
    reg [BURST_W-1:0]              issued_reg;
    reg [BURST_W-1:0]              acked_reg;
    reg [BEATS_W-1:0]              beats_reg;
    reg [WORD_CNT_W-1:0]           words_reg;
    reg [`RNV_FTL_DATA_W-1:0]      pack_reg;
    reg                            mbuf_valid_reg;
    reg                            mbuf_wait_reg;
    reg [    `RNV_FTL_BEAT_W-1:0]  mbuf_beat_reg;
    reg                            room_reg;
    reg                            done_reg;

    wire [BEATS_W-1:0] beats_issued = {issued_reg, 6'd0};
    wire               more_bursts  = (issued_reg != ALL_BURSTS) && !fatal;
    wire               owed         = active_reg && to_mem_reg && (beats_reg != beats_issued);
    wire               have_word    = fill_reg || (words_reg != {WORD_CNT_W{1'b0}});
    wire               mbuf_take    = mbuf_valid_reg && mbuf_req_ready;
    wire               read_words   = active_reg && !to_mem_reg;
    wire               fetch        = owed && !fill_reg && (words_reg == {WORD_CNT_W{1'b0}})
                                      && !mbuf_valid_reg && !mbuf_wait_reg;

    // End a move once every burst is answered and every word is through the buffer
    wire read_end  = read_words && !more_bursts && (beats_reg == beats_issued)
                     && (words_reg == {WORD_CNT_W{1'b0}}) && !mbuf_valid_reg;
    wire write_end = active_reg && to_mem_reg && !more_bursts && !owed && (acked_reg == issued_reg);

    assign start_ready    = !rst && !active_reg && !done_reg;
    assign done_valid     = done_reg;
    assign busy           = active_reg;
    assign ar_valid       = read_words && more_bursts;
    assign ar_addr        = {page_reg, issued_reg[2:0], {BURST_LSB{1'b0}}};
    assign r_room         = room_reg;
    assign aw_valid       = active_reg && to_mem_reg && more_bursts && !owed;
    assign aw_addr        = {page_reg, issued_reg[2:0], {BURST_LSB{1'b0}}};
    assign w_valid        = owed && have_word;
    assign w_data         = pack_reg[DATA_W-1:0];
    assign w_last         = (beats_reg[5:0] == 6'd63);
    assign w_owed         = owed;
    assign mbuf_req_valid = mbuf_valid_reg;
    assign mbuf_req_write = !to_mem_reg;
    assign mbuf_req_slot  = slot_reg;
    assign mbuf_req_beat  = mbuf_beat_reg;
    assign mbuf_req_data  = pack_reg;

    // Start and end moves
    always @(posedge clk) begin
        if (rst) begin
            active_reg <= 1'b0;
            done_reg   <= 1'b0;
        end else begin
            done_reg <= 1'b0;
            if (start_valid && start_ready) begin
                active_reg <= 1'b1;
            end else if (read_end || write_end) begin
                active_reg <= 1'b0;
                done_reg   <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (start_valid && start_ready) begin
            to_mem_reg <= start_to_mem || start_fill;
            fill_reg   <= start_fill;
            page_reg   <= start_page;
            slot_reg   <= start_slot;
        end
    end

    // Count bursts, beats and write responses
    always @(posedge clk) begin
        if (rst || (start_valid && start_ready)) begin
            issued_reg <= {BURST_W{1'b0}};
            acked_reg  <= {BURST_W{1'b0}};
            beats_reg  <= {BEATS_W{1'b0}};
        end else begin
            if (ar_take || aw_take) begin
                issued_reg <= issued_reg + 1'b1;
            end
            if (b_beat) begin
                acked_reg <= acked_reg + 1'b1;
            end
            if (r_beat || w_take) begin
                beats_reg <= beats_reg + 1'b1;
            end
        end
    end

    // Pack read words into a slot beat, or unpack a slot beat into words
    always @(posedge clk) begin
        if (rst || (start_valid && start_ready)) begin
            words_reg      <= {WORD_CNT_W{1'b0}};
            mbuf_valid_reg <= 1'b0;
            mbuf_wait_reg  <= 1'b0;
            mbuf_beat_reg  <= {`RNV_FTL_BEAT_W{1'b0}};
            room_reg       <= !rst;
        end else if (read_words) begin
            if (mbuf_take) begin
                mbuf_valid_reg <= 1'b0;
                mbuf_beat_reg  <= mbuf_beat_reg + 1'b1;
                words_reg      <= {WORD_CNT_W{1'b0}};
                room_reg       <= 1'b1;
            end else if (r_beat) begin
                words_reg      <= words_reg + 1'b1;
                mbuf_valid_reg <= (words_reg == FULL_PACK - 1'b1);
                room_reg       <= (words_reg != FULL_PACK - 1'b1);
            end
        end else begin
            room_reg <= 1'b1;
            if (fetch) begin
                mbuf_valid_reg <= 1'b1;
            end else if (mbuf_take) begin
                mbuf_valid_reg <= 1'b0;
                mbuf_wait_reg  <= 1'b1;
                mbuf_beat_reg  <= mbuf_beat_reg + 1'b1;
            end
            if (mbuf_rsp_valid && mbuf_wait_reg) begin
                mbuf_wait_reg <= 1'b0;
                words_reg     <= FULL_PACK;
            end else if (w_take && !fill_reg) begin
                words_reg <= words_reg - 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (start_valid && start_ready) begin
            pack_reg <= {(`RNV_FTL_DATA_W / DATA_W) {start_data}};
        end else if (r_beat && read_words) begin
            pack_reg <= {r_data, pack_reg[`RNV_FTL_DATA_W-1:DATA_W]};
        end else if (mbuf_rsp_valid && mbuf_wait_reg) begin
            pack_reg <= mbuf_rsp_data;
        end else if (w_take && !fill_reg) begin
            pack_reg <= {{DATA_W{1'b0}}, pack_reg[`RNV_FTL_DATA_W-1:DATA_W]};
        end
    end

endmodule
