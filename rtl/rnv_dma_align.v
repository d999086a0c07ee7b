// Dword alignment shifter
module rnv_dma_align #(
    parameter WIDTH   = 256,
    parameter SHIFT_W = 4
) (
    input  wire [  WIDTH-1:0] low_word,
    input  wire [  WIDTH-1:0] high_word,
    input  wire [SHIFT_W-1:0] shift,
    output wire [  WIDTH-1:0] aligned
);

    wire [2*WIDTH-1:0] pair = {high_word, low_word};

    // Take one word of the pair, starting shift dwords up
    // Only the low word of the shifted pair is used.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2*WIDTH-1:0] shifted = pair >> {shift, 5'b00000};
    /* verilator lint_on UNUSEDSIGNAL */

    assign aligned = shifted[WIDTH-1:0];

endmodule
