// Tag wait state and media pick
`include "rnv_defs.vh"

module rnv_tracker_pick (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     ctl_clear,
    input  wire                     ctl_stop,
    input  wire                     set_valid,
    input  wire [   `RNV_TAG_W-1:0] set_tag,
    input  wire [ `RNV_CLASS_W-1:0] set_class,
    input  wire                     set_write,
    input  wire                     mbx_set_valid,
    input  wire                     mbx_clear_valid,
    input  wire [   `RNV_TAG_W-1:0] mbx_clear_tag,
    output wire [`RNV_NUM_TAGS-1:0] mbx_pend,
    input  wire                     prp_slot_free,
    input  wire                     prp_write_slot_ok,
    input  wire                     prp_list_done,
    output wire                     disp_valid,
    input  wire                     disp_ready,
    output wire [   `RNV_TAG_W-1:0] disp_tag,
    output wire [ `RNV_CLASS_W-1:0] disp_class,
    output wire                     media_waiting
);

    localparam NUM_TAGS = `RNV_NUM_TAGS;
    localparam TAG_W = `RNV_TAG_W;
    localparam CLASS_W = `RNV_CLASS_W;

    localparam [NUM_TAGS-1:0] TAG_ONE = {{(NUM_TAGS - 1) {1'b0}}, 1'b1};
    localparam [CLASS_W-1:0] CLASS_ONE = {{(CLASS_W - 1) {1'b0}}, 1'b1};

    // A tag's state is {aux, high, low}: 000 none, 001 plain, 010 short list, 011 long Read,
    // 111 long Write, 100 mailbox. {high, low} is the media class plus one. Mailbox and long
    // Write share the aux bit, because a tag waits in one place only.
    reg [NUM_TAGS-1:0] state_low_reg;
    reg [NUM_TAGS-1:0] state_high_reg;
    reg [NUM_TAGS-1:0] state_aux_reg;
    reg [TAG_W-1:0] last_pick_reg;
    reg cand_valid_reg;
    reg [TAG_W-1:0] cand_tag_reg;
    reg disp_valid_reg;
    reg [TAG_W-1:0] disp_tag_reg;
    reg [CLASS_W-1:0] disp_class_reg;
    reg list_credit_reg;
    reg media_waiting_reg;

    wire first_any;

    // Split the state into classes
    wire [NUM_TAGS-1:0] plain_vec = state_low_reg & ~state_high_reg;
    wire [NUM_TAGS-1:0] short_vec = state_high_reg & ~state_low_reg;
    wire [NUM_TAGS-1:0] long_vec = state_high_reg & state_low_reg;
    wire [NUM_TAGS-1:0] long_read_vec = long_vec & ~state_aux_reg;
    wire [NUM_TAGS-1:0] long_write_vec = long_vec & state_aux_reg;

    // Lists need the credit, long lists a free pool slot as well, and long Writes room in
    // the Writes' share of the slots
    wire [NUM_TAGS-1:0] long_ok_vec = long_read_vec | (prp_write_slot_ok ? long_write_vec : {NUM_TAGS{1'b0}});
    wire [NUM_TAGS-1:0] list_vec = short_vec | (prp_slot_free ? long_ok_vec : {NUM_TAGS{1'b0}});
    wire [NUM_TAGS-1:0] eligible = plain_vec | (list_credit_reg ? list_vec : {NUM_TAGS{1'b0}});

    // Search for the next candidate, round robin by tag
    wire [TAG_W-1:0] search_tag;

    // Load the registered candidate into an empty disp register while it is still
    // eligible. The search and the load sit in different cycles to keep both short;
    // the candidate found in a load cycle is the tag just loaded, which fails the
    // check next cycle, and the disp register is not empty again before then.
    wire [CLASS_W-1:0] cand_state = {state_high_reg[cand_tag_reg], state_low_reg[cand_tag_reg]};
    wire [CLASS_W-1:0] cand_class = cand_state - CLASS_ONE;
    wire cand_long = (cand_class == `RNV_CLASS_LONG);
    wire cand_plain = (cand_class == `RNV_CLASS_PLAIN);
    wire cand_write = state_aux_reg[cand_tag_reg];
    wire cand_slot = prp_slot_free && (!cand_write || prp_write_slot_ok);
    wire cand_eligible = (cand_state != {CLASS_W{1'b0}})
                       && (cand_plain || (list_credit_reg && (!cand_long || cand_slot)));
    wire load = !disp_valid_reg && cand_valid_reg && cand_eligible && !ctl_stop;
    wire load_list = load && !cand_plain;

    // Decode state changes
    wire [CLASS_W-1:0] set_state = set_class + CLASS_ONE;
    wire set_aux = (set_valid && set_write && (set_class == `RNV_CLASS_LONG)) || mbx_set_valid;
    wire [NUM_TAGS-1:0] head_onehot = TAG_ONE << set_tag;
    wire [NUM_TAGS-1:0] set_onehot = set_valid ? head_onehot : {NUM_TAGS{1'b0}};
    wire [NUM_TAGS-1:0] aux_onehot = set_aux ? head_onehot : {NUM_TAGS{1'b0}};
    wire [NUM_TAGS-1:0] clear_onehot = load ? (TAG_ONE << cand_tag_reg) : {NUM_TAGS{1'b0}};
    wire [NUM_TAGS-1:0] mbx_clear_onehot = mbx_clear_valid ? (TAG_ONE << mbx_clear_tag) : {NUM_TAGS{1'b0}};

    assign disp_valid    = disp_valid_reg;
    assign disp_tag      = disp_tag_reg;
    assign disp_class    = disp_class_reg;
    assign media_waiting = media_waiting_reg;
    assign mbx_pend      = state_aux_reg & ~state_low_reg;

    // Keep one state per tag
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            state_low_reg  <= {NUM_TAGS{1'b0}};
            state_high_reg <= {NUM_TAGS{1'b0}};
            state_aux_reg  <= {NUM_TAGS{1'b0}};
        end else begin
            state_low_reg  <= (state_low_reg & ~clear_onehot) | (set_state[0] ? set_onehot : {NUM_TAGS{1'b0}});
            state_high_reg <= (state_high_reg & ~clear_onehot) | (set_state[1] ? set_onehot : {NUM_TAGS{1'b0}});
            state_aux_reg  <= (state_aux_reg & ~clear_onehot & ~mbx_clear_onehot) | aux_onehot;
        end
    end

    // Find the lowest eligible tag above the last pick, else the lowest
    rnv_rr_find #(
        .N    (NUM_TAGS),
        .IDX_W(TAG_W)
    ) u_find (
        .bits (eligible),
        .last (last_pick_reg),
        .found(first_any),
        .index(search_tag)
    );

    // Register the candidate
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            cand_valid_reg <= 1'b0;
        end else begin
            cand_valid_reg <= first_any;
        end
    end

    always @(posedge clk) begin
        cand_tag_reg <= search_tag;
    end

    // Present the pick until the walker takes it
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            disp_valid_reg <= 1'b0;
            last_pick_reg  <= {TAG_W{1'b1}};
        end else if (load) begin
            disp_valid_reg <= 1'b1;
            last_pick_reg  <= cand_tag_reg;
        end else if (disp_ready) begin
            disp_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (load) begin
            disp_tag_reg   <= cand_tag_reg;
            disp_class_reg <= cand_class;
        end
    end

    // Hold one list credit, returned when the walker is done with the list
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            list_credit_reg <= 1'b1;
        end else if (load_list) begin
            list_credit_reg <= 1'b0;
        end else if (prp_list_done) begin
            list_credit_reg <= 1'b1;
        end
    end

    // Flag media commands waiting for the admin tag reserve
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            media_waiting_reg <= 1'b0;
        end else begin
            media_waiting_reg <= |(state_low_reg | state_high_reg);
        end
    end

endmodule
