// Reset synchronizer: asserts asynchronously, releases on the clock.
module hem_reset_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);
endmodule
