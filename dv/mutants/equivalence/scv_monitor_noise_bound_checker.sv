// Bound on the mean amplitude of the noise estimator
`include "scv_formal_assert.svh"

module scv_monitor_noise_bound_checker #(
    parameter  int MON_LANES   = 4,
    parameter  int WINDOW_LOG2 = 8,
    parameter  int SUM_W       = 32,
    parameter  int MEAN_W      = 20,
    localparam int LANE_MAX    = 2 * 1016,
    localparam int BLOCK_MAX   = MON_LANES * LANE_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic [WINDOW_LOG2-1:0] block_count,
    input logic [SUM_W-1:0] sum_amplitude,
    input logic variance_valid,
    input logic [MEAN_W-1:0] variance_mean
);

  // A rotated component never exceeds 1016 LSB, so a block adds at most BLOCK_MAX
  `SCV_ASSERT(window_sum_bound, sum_amplitude <= SUM_W'(block_count) * SUM_W'(BLOCK_MAX))

  // The mean readout stays below 1024 LSB, where signal_amplitude would saturate
  `SCV_ASSERT(mean_bound, !variance_valid || variance_mean < MEAN_W'(1 << 18))

endmodule
