// Skid buffer
module rnv_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             clear,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

    reg             out_valid_reg;
    reg [WIDTH-1:0] out_data_reg;
    reg             skid_valid_reg;
    reg [WIDTH-1:0] skid_data_reg;
    reg             live_reg;

    wire take      = s_valid && s_ready;
    wire out_open  = !out_valid_reg || m_ready;

    assign s_ready = live_reg && !skid_valid_reg;
    assign m_valid = out_valid_reg;
    assign m_data  = out_data_reg;

    // Move beats through the output and skid registers
    always @(posedge clk) begin
        if (rst || clear) begin
            out_valid_reg  <= 1'b0;
            skid_valid_reg <= 1'b0;
        end else if (out_open) begin
            out_valid_reg  <= skid_valid_reg || take;
            skid_valid_reg <= 1'b0;
        end else if (take) begin
            skid_valid_reg <= 1'b1;
        end
    end

    // Open the input once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    always @(posedge clk) begin
        if (out_open) begin
            out_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
        end
        if (!out_open && take) begin
            skid_data_reg <= s_data;
        end
    end

endmodule
