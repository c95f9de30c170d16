// Power rise never armed while the signal stays above the loss-of-signal threshold, and no fade
// ends on noise whose blocks spread by less than los_return
`include "scv_formal_assert.svh"

module scv_supervisor_rise_checker
  import scv_pkg::*;
#(
    parameter bit FAIR = 1'b1,
    localparam int REF_W = POWER_W + 4
) (
    input logic clk,
    input logic rst_n,
    input logic low_seen,
    input logic watch_loss,
    input logic power_low,
    input logic [7:0] low_count,
    input logic [REF_W-1:0] low_level,
    input logic loss,
    input logic back,
    input logic watch_return,
    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic [5:0] los_return,
    input logic [REF_W-1:0] fade_level,
    input logic [POWER_W-1:0] fade_floor
);

  // Only a block below the threshold arms the rise, and the fair stimulus never sends one
  if (FAIR) begin : g_fair
    `SCV_ASSERT(no_low_block, !low_seen)
  end

  // Lowest block power of the low run, and since the low run that declared the fade began
  logic [POWER_W-1:0] run_lowest;
  logic [POWER_W-1:0] run_lowest_next;
  logic [POWER_W-1:0] lowest;

  assign run_lowest_next = low_count == '0 || power < run_lowest ? power : run_lowest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_lowest <= '0;
      lowest <= '0;
    end else begin
      if (watch_loss && power_valid && power_low) begin
        run_lowest <= run_lowest_next;
      end
      if (loss) begin
        lowest <= run_lowest_next;
      end else if (watch_return && power_valid && power < lowest) begin
        lowest <= power;
      end
    end
  end

  // The fade's floor never lies below its lowest block, so a return must rise los_return above that
  // block. The first three are the invariants that carry the induction.
  `SCV_ASSERT(run_level_above_lowest, low_count == '0 || low_level >= {run_lowest, 4'b0000})

  `SCV_ASSERT(level_above_lowest, !watch_return || fade_level >= {lowest, 4'b0000})

  `SCV_ASSERT(floor_above_lowest, !watch_return || fade_floor >= lowest)

  `SCV_ASSERT(no_return_on_noise, !(back && {1'b0, power} < {1'b0, lowest} + {4'b0000, los_return}))

endmodule
