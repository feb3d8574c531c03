// Cache state probe

module lnd_top_cache_probe #(
    parameter int SetsPerSlice = 1024
) (
    input logic clk,
    input logic rst_n
);

endmodule
