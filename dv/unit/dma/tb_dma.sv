// Data mover unit testbench
`timescale 1ns / 1ps

module tb_dma;

    logic clk = 1'b0;
    logic h2m_finished;
    logic m2h_finished;
    int   h2m_passed;
    int   h2m_failed;
    int   m2h_passed;
    int   m2h_failed;

    always #1.5 clk = ~clk;

    dma_h2m_bench u_h2m (
        .clk     (clk),
        .finished(h2m_finished),
        .passed  (h2m_passed),
        .failed  (h2m_failed)
    );

    dma_m2h_bench u_m2h (
        .clk     (clk),
        .finished(m2h_finished),
        .passed  (m2h_passed),
        .failed  (m2h_failed)
    );

    // Report once both benches are done
    initial begin
        wait (h2m_finished && m2h_finished);
        if (h2m_failed + m2h_failed != 0) begin
            $error("data mover unit test failed");
        end
        $display("%0d passed, %0d failed", h2m_passed + m2h_passed, h2m_failed + m2h_failed);
        $finish;
    end

endmodule
