// FTL read fences
`include "rnv_ftl_defs.vh"

module rnv_ftl_cmd_fence (
    input  wire clk,
    input  wire rst,
    input  wire lookup_issue,
    input  wire retire_hm,
    input  wire retire_hm_odd,
    input  wire retire_opq,
    input  wire retire_opq_odd,
    input  wire retire_hrd,
    input  wire retire_hrd_odd,
    input  wire retire_drop,
    input  wire retire_drop_odd,
    input  wire gfn_req_valid,
    output wire gfn_req_ready,
    output wire gfn_done_valid,
    input  wire afn_req_valid,
    output wire afn_req_ready,
    output wire afn_done_valid,
    output wire fence_epoch
);

    localparam CNT_W = `RNV_FTL_SLOT_W + 1;
    localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

    reg             live_reg;
    reg [CNT_W-1:0] even_reg;
    reg [CNT_W-1:0] odd_reg;
    reg             epoch_reg;
    reg             draining_reg;
    reg             drain_gc_reg;
    reg             drain_alloc_reg;
    reg             gfn_done_reg;
    reg             afn_done_reg;
    reg             issue_reg;
    reg             issue_odd_reg;
    reg             drop_reg;
    reg             drop_odd_reg;

    wire open = live_reg && !rst;

    // Open the ports once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Count retirements of each epoch; a drop is decided late and counted a cycle later
    wire [2:0] retire_even = {2'b00, retire_hm && !retire_hm_odd} + {2'b00, retire_opq && !retire_opq_odd} +
                             {2'b00, retire_hrd && !retire_hrd_odd} + {2'b00, drop_reg && !drop_odd_reg};
    wire [2:0] retire_odd = {2'b00, retire_hm && retire_hm_odd} + {2'b00, retire_opq && retire_opq_odd} +
                            {2'b00, retire_hrd && retire_hrd_odd} + {2'b00, drop_reg && drop_odd_reg};

    // Flip the epoch on a request, answer once the old epoch has drained
    // A request that arrives while a flip drains waits for the next flip.
    wire take_gc = gfn_req_valid && gfn_req_ready;
    wire take_alloc = afn_req_valid && afn_req_ready;
    wire start = take_gc || take_alloc;
    // Count a lookup one cycle after its issue, in the epoch it was issued in, because the
    // issue is decided late in the cycle. A drain waits for a lookup not yet counted.
    wire issue_old = issue_reg && (issue_odd_reg != epoch_reg);
    wire drained = draining_reg && ((epoch_reg ? even_reg : odd_reg) == {CNT_W{1'b0}}) && !issue_old;

    assign gfn_req_ready = open && !draining_reg;
    assign afn_req_ready = open && !draining_reg;

    always @(posedge clk) begin
        if (rst) begin
            even_reg        <= {CNT_W{1'b0}};
            odd_reg         <= {CNT_W{1'b0}};
            epoch_reg       <= 1'b0;
            draining_reg    <= 1'b0;
            drain_gc_reg    <= 1'b0;
            drain_alloc_reg <= 1'b0;
            gfn_done_reg    <= 1'b0;
            afn_done_reg    <= 1'b0;
            issue_reg       <= 1'b0;
            issue_odd_reg   <= 1'b0;
            drop_reg        <= 1'b0;
            drop_odd_reg    <= 1'b0;
        end else begin
            issue_reg     <= lookup_issue;
            issue_odd_reg <= epoch_reg;
            drop_reg      <= retire_drop;
            drop_odd_reg  <= retire_drop_odd;
            even_reg      <= even_reg + ((issue_reg && !issue_odd_reg) ? CNT_ONE : {CNT_W{1'b0}}) -
                             {{(CNT_W - 3) {1'b0}}, retire_even};
            odd_reg       <= odd_reg + ((issue_reg && issue_odd_reg) ? CNT_ONE : {CNT_W{1'b0}}) -
                             {{(CNT_W - 3) {1'b0}}, retire_odd};
            gfn_done_reg  <= drained && drain_gc_reg;
            afn_done_reg  <= drained && drain_alloc_reg;
            if (start) begin
                epoch_reg       <= !epoch_reg;
                draining_reg    <= 1'b1;
                drain_gc_reg    <= take_gc;
                drain_alloc_reg <= take_alloc;
            end else if (drained) begin
                draining_reg <= 1'b0;
            end
        end
    end

    assign fence_epoch = epoch_reg;
    assign gfn_done_valid = gfn_done_reg && !rst;
    assign afn_done_valid = afn_done_reg && !rst;

endmodule
