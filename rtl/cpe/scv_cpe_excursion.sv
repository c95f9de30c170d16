// Excursion flags. The unwrapped estimate of each symbol is compared with the one SPAN symbols
// earlier, and a net movement on the shorter arc of a turn at or above a limit is flagged. The limit
// follows the noise: a level register per polarization averages the movement of lanes 0 to 7 over
// earlier blocks, and the limit is a multiple of it between a floor and a ceiling. Windows of N = 2
// and 3 use the estimate that N = 4 gives, on the shorter arc of one period. The leak of the level
// is set per build for a time constant of about 1,000 symbols.
module scv_cpe_excursion
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    localparam int POSITION_W = 11,
    localparam int NEAR_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input scv_mod_e in_modulation,
    input logic [3:0] in_window,
    input logic [POLS-1:0][LANES-1:0][POSITION_W-1:0] position,
    input logic [POLS-1:0][LANES-1:0] position_valid,
    input logic [POLS-1:0][LANES-1:0][NEAR_W-1:0] near_position,
    input logic [POLS-1:0][LANES-1:0] near_valid,
    input logic [POLS-1:0] quiet,
    output logic [POLS-1:0][LANES-1:0] excursion,
    output logic setting_changed,
    output logic setting_unsettled
);

  localparam int SPAN = 8;
  localparam int N_FIRST = 4;
  localparam int BPSK_W = POSITION_W - 1;
  localparam int LEVEL_SHIFT = $clog2(1024 / LANES);
  localparam int LEVEL_W = 10 + LEVEL_SHIFT;
  localparam int LEVEL_LANES = 8;
  localparam int CAP_W = 7;
  localparam int SUM_W = CAP_W + $clog2(LEVEL_LANES);
  localparam int LIMIT_W = LEVEL_W - LEVEL_SHIFT;
  localparam logic [LIMIT_W-1:0] CEILING = 224;
  localparam logic [LIMIT_W-1:0] FLOOR = 144;
  localparam logic [LIMIT_W-1:0] FLOOR_WIDE = 160;

  logic [POLS-1:0][LANES-1:0][POSITION_W-1:0] chosen;
  logic [POLS-1:0][LANES-1:0] chosen_valid;
  logic [POLS-1:0][SPAN-1:0][POSITION_W-1:0] history;
  logic [POLS-1:0][SPAN-1:0] history_valid;
  logic [POLS-1:0][LANES-1:0][POSITION_W-2:0] moved, moved_q;
  logic [POLS-1:0][LANES-1:0] pair, pair_q;
  logic stage_valid;
  logic [3:0] stage_window;
  scv_mod_e stage_modulation;
  logic [POLS-1:0] quiet_q;
  logic [3:0] last_window, prior_window;
  scv_mod_e last_modulation, prior_modulation;
  logic last_known, prior_known;
  logic changed, unsettled;
  logic [POLS-1:0][LEVEL_W-1:0] level_before;
  logic [POLS-1:0][SUM_W-1:0] total_q;
  logic [POLS-1:0] update_q;
  logic restart_q;
  logic update_valid;
  logic [POLS-1:0][LEVEL_W-1:0] level;
  logic [POLS-1:0][LIMIT_W-1:0] limit;
  logic [POLS-1:0][SUM_W-1:0] total;

  // Position the rule watches
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        if (in_window < 4'(N_FIRST)) begin
          chosen[p][i] = POSITION_W'(near_position[p][i]);
          chosen_valid[p][i] = near_valid[p][i];
        end else begin
          chosen[p][i] = position[p][i];
          chosen_valid[p][i] = position_valid[p][i];
        end
      end
    end
  end

  // Net movement against the symbol SPAN earlier, as a magnitude
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        logic [POSITION_W-1:0] earlier;
        logic earlier_valid;
        logic signed [POSITION_W-1:0] movement;
        logic signed [BPSK_W-1:0] half_movement;
        logic signed [NEAR_W-1:0] near_movement;
        if (i < SPAN) begin
          earlier = history[p][i];
          earlier_valid = history_valid[p][i];
        end else begin
          earlier = chosen[p][i-SPAN];
          earlier_valid = chosen_valid[p][i-SPAN];
        end
        movement = chosen[p][i] - earlier;
        half_movement = movement[BPSK_W-1:0];
        near_movement = movement[NEAR_W-1:0];

        // A turn is 2048 in QPSK and 1024 in BPSK, a period 512 in both
        if (in_window < 4'(N_FIRST)) begin
          moved[p][i] = (POSITION_W - 1)'(near_movement < 0 ? -near_movement : near_movement);
        end else if (in_modulation == MOD_BPSK) begin
          moved[p][i] = (POSITION_W - 1)'(half_movement < 0 ? -half_movement : half_movement);
        end else begin
          moved[p][i] = movement == -POSITION_W'(1024) ? (POSITION_W - 1)'(1023)
              : (POSITION_W - 1)'(movement < 0 ? -movement : movement);
        end
        pair[p][i] = earlier_valid && chosen_valid[p][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    moved_q <= moved;
    pair_q <= pair;
    quiet_q <= quiet;
    stage_window <= in_window;
    stage_modulation <= in_modulation;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
  end

  // Last SPAN positions of the previous valid block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid <= '0;
    end else if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        history_valid[p] <= chosen_valid[p][LANES-1-:SPAN];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        history[p] <= chosen[p][LANES-1-:SPAN];
      end
    end
  end

  // A block whose window or modulation differs from one of the two valid blocks before it is compared
  // against the ceiling, and the first such block starts the level again from the top, since the
  // movement it learnt belongs to the old setting.
  assign changed = last_known && (stage_window != last_window || stage_modulation != last_modulation);
  assign unsettled = changed
      || (prior_known && (stage_window != prior_window || stage_modulation != prior_modulation));

  assign setting_changed = changed;
  assign setting_unsettled = unsettled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_known <= 1'b0;
      prior_known <= 1'b0;
    end else if (stage_valid) begin
      last_known <= 1'b1;
      prior_known <= last_known;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      last_window <= stage_window;
      last_modulation <= stage_modulation;
      prior_window <= last_window;
      prior_modulation <= last_modulation;
    end
  end

  // Limit from the level after the valid block two before this one. The level of the block just
  // before is updated in this cycle when it came without a bubble, and was saved in level_before
  // when it came earlier, so the source does not depend on the bubbles.
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      logic [LIMIT_W-1:0] source;
      logic [6:0] scale;
      logic [LIMIT_W-1:0] floor;
      logic [LIMIT_W-1:0] scaled;
      source = update_valid ? level[p][LEVEL_W-1:LEVEL_SHIFT] : level_before[p][LEVEL_W-1:LEVEL_SHIFT];
      scale = stage_window <= 4'd5 ? 7'd52 : 7'd64;
      floor = stage_window >= 4'd8 ? FLOOR_WIDE : FLOOR;
      scaled = LIMIT_W'(((LIMIT_W + 7)'(source) * (LIMIT_W + 7)'(scale)) >> 6);
      if (unsettled || scaled > CEILING) limit[p] = CEILING;
      else if (scaled < floor) limit[p] = floor;
      else limit[p] = scaled;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        excursion[p][i] <= pair_q[p][i] && moved_q[p][i] >= (POSITION_W - 1)'(limit[p]);
      end
    end
  end

  // Capped movement of lanes 0 to 7, so that excursions and slips hardly move the level
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      total[p] = '0;
      for (int i = 0; i < LEVEL_LANES; i++) begin
        total[p] += moved_q[p][i] > (POSITION_W - 1)'((1 << CAP_W) - 1) ? SUM_W'((1 << CAP_W) - 1)
            : SUM_W'(moved_q[p][i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      total_q[p] <= total[p];
      update_q[p] <= &pair_q[p][LEVEL_LANES-1:0] && !quiet_q[p];
    end
    restart_q <= changed;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= stage_valid;
    end
  end

  // The level moves one cycle after the compare, and only after a block whose lanes 0 to 7 all
  // compared and carry no low-power symbol, so a fade leaves the level of the link before it. Reset
  // starts it at the top, so the limit starts at the ceiling and comes down as the link is seen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '1;
      level_before <= '1;
    end else if (update_valid) begin
      level_before <= level;
      for (int p = 0; p < POLS; p++) begin
        if (restart_q) begin
          level[p] <= '1;
        end else if (update_q[p]) begin
          level[p] <= level[p] + LEVEL_W'(total_q[p]) - (level[p] >> LEVEL_SHIFT);
        end
      end
    end
  end

endmodule
