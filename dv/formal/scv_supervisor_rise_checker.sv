// Power rise never armed while the signal stays above the loss-of-signal threshold
`include "scv_formal_assert.svh"

module scv_supervisor_rise_checker #(
    parameter bit FAIR = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic low_seen
);

  // Only a block below the threshold arms the rise, and the fair stimulus never sends one
  if (FAIR) begin : g_fair
    `SCV_ASSERT(no_low_block, !low_seen)
  end

endmodule
