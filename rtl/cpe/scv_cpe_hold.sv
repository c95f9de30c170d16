// Hold of the last clean estimate. An output lane whose window has no leaf free of saturation and
// burst takes the estimate of the nearest lower lane that has one, or the estimate carried from the
// previous valid block, so a clipped burst and its neighbors leave no step for the unwrapping. The
// search is a parallel prefix over the lanes, one 2:1 select per level, and shares its cycle with
// the rounding.
module scv_cpe_hold
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    localparam int ESTIMATE_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [LANES-1:0] symbol_present,
    input logic [POLS-1:0][LANES-1:0][ESTIMATE_W-1:0] estimate,
    input logic [POLS-1:0][LANES-1:0] estimate_clean,
    output logic [POLS-1:0][LANES-1:0][ESTIMATE_W-1:0] held_estimate,
    output logic [POLS-1:0][LANES-1:0] held_valid
);

  localparam int STEPS = $clog2(LANES);

  typedef logic [LANES-1:0][ESTIMATE_W-1:0] lane_estimates_t;

  lane_estimates_t nearest[POLS];
  logic [POLS-1:0][LANES-1:0] found;
  logic [POLS-1:0][LANES-1:0] source_valid;
  logic [POLS-1:0][ESTIMATE_W-1:0] carry;
  logic [POLS-1:0] carry_valid;

  // Nearest clean lane at or below each lane
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      lane_estimates_t value;
      lane_estimates_t next_value;
      logic [LANES-1:0] seen;
      logic [LANES-1:0] next_seen;
      value = estimate[p];
      seen  = estimate_clean[p];
      for (int s = 0; s < STEPS; s++) begin
        next_value = value;
        next_seen  = seen;
        for (int i = 1 << s; i < LANES; i++) begin
          if (!seen[i]) begin
            next_value[i] = value[i-(1<<s)];
            next_seen[i]  = seen[i-(1<<s)];
          end
        end
        value = next_value;
        seen  = next_seen;
      end
      nearest[p] = value;
      found[p]   = seen;
    end
  end

  // Carried estimate below lane 0
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        held_estimate[p][i] = found[p][i] ? nearest[p][i] : carry[p];
        source_valid[p][i]  = found[p][i] || carry_valid[p];
      end
    end
  end

  // An absent symbol is never given a held estimate, so the lanes before the first real symbol
  // after reset stay out of the jump numbers and the doubt rules.
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      held_valid[p] = estimate_clean[p] | (source_valid[p] & symbol_present);
    end
  end

  // Reset leaves nothing to hold, so outputs without a clean leaf stay invalid until the first
  // clean estimate.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry <= '0;
      carry_valid <= '0;
    end else if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        carry[p] <= held_estimate[p][LANES-1];
        carry_valid[p] <= source_valid[p][LANES-1];
      end
    end
  end

endmodule
