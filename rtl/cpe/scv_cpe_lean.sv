// Lean rule for short carrier excursions. Every symbol is compared with the estimate nine symbols
// back, whose window has not reached it, and the residuals of both polarizations are added, since the
// carrier is common. The sums are clamped per symbol and summed over runs of one to four symbols, and
// a run whose sum reaches its limit raises the step flag on those of its symbols that lean its way, on
// both polarizations, unless it follows the end of a run of the other sign, as the symbols after a
// returning excursion do. The limits come from the sum of both polarizations' residual levels.
module scv_cpe_lean
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    localparam int FRACTION_W = 9,
    localparam int PSI_W = 9,
    localparam int RUN = 4,
    localparam int SYMBOLS = LANES + RUN - 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input scv_mod_e in_modulation,
    input logic [POLS-1:0][LANES-1:0][FRACTION_W-1:0] fraction,
    input logic [POLS-1:0][LANES-1:0] fraction_usable,
    input logic [POLS-1:0][SYMBOLS-1:0][PSI_W-1:0] psi,
    input logic [POLS-1:0][SYMBOLS-1:0] psi_clean,
    input logic [POLS-1:0] quiet,
    input logic [POLS-1:0][LANES-1:0] step,
    input logic setting_changed,
    input logic setting_unsettled,
    output logic [POLS-1:0][LANES-1:0] step_out
);

  localparam int REFERENCES = CPE_N_MAX + 1;
  localparam int RESIDUAL_W = FRACTION_W;
  localparam int COMBINED_W = RESIDUAL_W + 2;
  localparam int TERM_W = 10;
  localparam int TOTAL_W = TERM_W + 2;
  localparam int LEVEL_SHIFT = $clog2(1024 / LANES);
  localparam int LEVEL_W = 10 + LEVEL_SHIFT;
  localparam int LEVEL_LANES = 8;
  localparam int CAP_W = 7;
  localparam int SUM_W = CAP_W + $clog2(LEVEL_LANES);
  localparam int BOTH_W = 11;
  localparam int SCALED_W = BOTH_W + 9;
  localparam int LIMIT_W = 11;
  localparam int ECHO = 20;
  localparam int SAME_GAP = 5;
  localparam int MARKS = ECHO + RUN - 1;
  localparam logic [LIMIT_W-1:0] CEILING = 1536;
  localparam logic signed [COMBINED_W-1:0] LEAN = 192;
  localparam logic signed [RESIDUAL_W-1:0] NEAR_HALF = 144;
  localparam logic signed [COMBINED_W-1:0] FOLDED = 352;
  localparam logic signed [COMBINED_W-1:0] EDGE = 464;
  localparam logic signed [COMBINED_W:0] CLAMP = 400;
  localparam logic signed [RESIDUAL_W:0] APART = 256;
  localparam logic signed [COMBINED_W:0] APART_TERM = 180;
  localparam logic [7:0] SCALE[RUN] = '{8'd48, 8'd110, 8'd131, 8'd143};
  localparam logic [9:0] OFFSET[RUN] = '{10'd0, 10'd676, 10'd765, 10'd695};
  localparam logic [LIMIT_W-1:0] FLOOR = 192;
  localparam logic [LIMIT_W-1:0] FLOORS[RUN] = '{FLOOR, 11'd384, 11'd576, 11'd768};

  logic [POLS-1:0][REFERENCES-1:0][FRACTION_W-1:0] previous;
  logic [POLS-1:0][REFERENCES-1:0] previous_usable;
  logic signed [RESIDUAL_W-1:0] residual[POLS][SYMBOLS];
  logic signed [RESIDUAL_W-1:0] residual_q[POLS][LEVEL_LANES];
  logic signed [COMBINED_W-1:0] combined[SYMBOLS];
  logic signed [COMBINED_W-1:0] combined_q[SYMBOLS];
  logic [POLS-1:0][SYMBOLS-1:0] usable;
  logic [SYMBOLS-1:0] both_usable, both_usable_q;
  logic [SYMBOLS-1:0] apart, apart_q;
  logic [POLS-1:0][LEVEL_LANES-1:0] level_usable_q;
  logic [POLS-1:0] quiet_q;
  logic valid_q, valid_run, update_valid;
  logic signed [TERM_W-1:0] upward[SYMBOLS];
  logic signed [TERM_W-1:0] downward[SYMBOLS];
  logic signed [TOTAL_W-1:0] rising_total[RUN][LANES];
  logic signed [TOTAL_W-1:0] falling_total[RUN][LANES];
  logic [RUN-1:0][LANES-1:0] whole_run, unclear_rise_run, unclear_fall_run;
  logic [RUN-1:0][LANES-1:0] folded_rise_run, folded_fall_run;
  logic [LANES-1:0] leans_up, leans_down;
  logic [RUN-1:0][LANES-1:0] raw_rise, raw_fall;
  logic [MARKS-1:0] previous_source_rise, previous_source_fall;
  logic [ECHO+SYMBOLS-1:0] source_rise, source_fall;
  logic [LANES-1:0] echo_of_rise, echo_of_fall, late_rise, late_fall;
  logic [RUN-1:0][RUN-2:0] previous_rise, previous_fall;
  logic [RUN-1:0][LANES+RUN-2:0] rise, fall;
  logic [LANES-1:0] any_rise, any_fall;
  logic [RUN-1:0][LIMIT_W-1:0] limit, limit_q, limit_now;
  logic [POLS-1:0][LEVEL_LANES-1:0][CAP_W-1:0] capped_run;
  logic [POLS-1:0] level_usable_run;
  logic [POLS-1:0][LANES-1:0] step_run;
  logic [POLS-1:0][LEVEL_W-1:0] level, level_before;
  logic [POLS-1:0][SUM_W-1:0] capped_total, capped_total_q;
  logic [POLS-1:0] update_q;
  logic restart_q;

  // Block valid per stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      valid_run <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      valid_q <= in_valid;
      valid_run <= valid_q;
      update_valid <= valid_run;
    end
  end

  // Residual against the estimate REFERENCES symbols back, whose window has not reached the symbol
  // at any N
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < SYMBOLS; i++) begin
        logic [FRACTION_W-1:0] earlier;
        logic earlier_usable;
        logic [FRACTION_W-1:0] doubled;
        if (i >= REFERENCES) begin
          earlier = fraction[p][i-REFERENCES];
          earlier_usable = fraction_usable[p][i-REFERENCES];
        end else begin
          earlier = previous[p][i];
          earlier_usable = previous_usable[p][i];
        end
        if (in_modulation == MOD_BPSK) doubled = {psi[p][i][PSI_W-2:0], 1'b0};
        else doubled = {psi[p][i][PSI_W-3:0], 2'b00};
        residual[p][i] = doubled - earlier;
        usable[p][i]   = psi_clean[p][i] && earlier_usable;
      end
    end
  end

  // Both polarizations. Y moves by a period only when both residuals stand near the half period on
  // opposite sides, because a noisy pair such as -18 and +30 degrees would otherwise count as -40 each.
  // A pair left more than half a period apart is marked, since one of them may have wrapped.
  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) begin
      logic [POLS-1:0] high, low;
      logic signed [COMBINED_W-1:0] total;
      logic signed [  RESIDUAL_W:0] difference;
      for (int p = 0; p < POLS; p++) begin
        high[p] = residual[p][i] >= NEAR_HALF;
        low[p]  = residual[p][i] <= -NEAR_HALF;
      end
      total = COMBINED_W'(residual[0][i]) + COMBINED_W'(residual[1][i]);
      difference = (RESIDUAL_W + 1)'(residual[0][i]) - (RESIDUAL_W + 1)'(residual[1][i]);
      if (high[0] && low[1]) combined[i] = total + COMBINED_W'(512);
      else if (low[0] && high[1]) combined[i] = total - COMBINED_W'(512);
      else combined[i] = total;
      apart[i] = !(high[0] && low[1]) && !(low[0] && high[1]) && (difference > APART || difference < -APART);
      both_usable[i] = usable[0][i] && usable[1][i];
    end
  end

  always_ff @(posedge clk) begin
    combined_q <= combined;
    both_usable_q <= both_usable;
    apart_q <= apart;
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LEVEL_LANES; i++) begin
        residual_q[p][i] <= residual[p][i];
        level_usable_q[p][i] <= usable[p][i];
      end
    end
    quiet_q <= quiet;
  end

  // Last estimates of the previous valid block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_usable <= '0;
    end else if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        previous_usable[p] <= fraction_usable[p][LANES-1-:REFERENCES];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        previous[p] <= fraction[p][LANES-1-:REFERENCES];
      end
    end
  end

  // Folded and clamped terms. A symbol pushed past the decision boundary folds to the far side, so
  // each direction takes a value of FOLDED or more the other way as its own, one period on. A marked
  // pair also offers each direction the sum one period on, held to APART_TERM so that two noisy pairs
  // stay below the 2-symbol floor.
  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) begin
      logic signed [COMBINED_W:0] up_value, down_value, up_other, down_other;
      up_value = combined_q[i] <= -FOLDED ? (COMBINED_W + 1)'(combined_q[i]) + (COMBINED_W + 1)'(1024)
          : (COMBINED_W + 1)'(combined_q[i]);
      down_value = combined_q[i] >= FOLDED ? (COMBINED_W + 1)'(combined_q[i]) - (COMBINED_W + 1)'(1024)
          : (COMBINED_W + 1)'(combined_q[i]);
      if (up_value > CLAMP) upward[i] = TERM_W'(CLAMP);
      else if (up_value < -CLAMP) upward[i] = -TERM_W'(CLAMP);
      else upward[i] = TERM_W'(up_value);
      if (down_value > CLAMP) downward[i] = TERM_W'(CLAMP);
      else if (down_value < -CLAMP) downward[i] = -TERM_W'(CLAMP);
      else downward[i] = TERM_W'(down_value);

      up_other   = (COMBINED_W + 1)'(combined_q[i]) + (COMBINED_W + 1)'(512);
      down_other = (COMBINED_W + 1)'(combined_q[i]) - (COMBINED_W + 1)'(512);
      if (up_other > APART_TERM) up_other = APART_TERM;
      if (down_other < -APART_TERM) down_other = -APART_TERM;
      if (apart_q[i] && up_other > (COMBINED_W + 1)'(upward[i])) upward[i] = TERM_W'(up_other);
      if (apart_q[i] && down_other < (COMBINED_W + 1)'(downward[i]))
        downward[i] = TERM_W'(down_other);
    end
  end

  // Run sums of 1 to 4 symbols, pairs first
  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [TOTAL_W-1:0] first_rise, second_rise, first_fall, second_fall;
      first_rise  = TOTAL_W'(upward[k]) + TOTAL_W'(upward[k+1]);
      second_rise = TOTAL_W'(upward[k+2]) + TOTAL_W'(upward[k+3]);
      first_fall  = TOTAL_W'(downward[k]) + TOTAL_W'(downward[k+1]);
      second_fall = TOTAL_W'(downward[k+2]) + TOTAL_W'(downward[k+3]);
      rising_total[0][k]  <= TOTAL_W'(upward[k]);
      rising_total[1][k]  <= first_rise;
      rising_total[2][k]  <= first_rise + TOTAL_W'(upward[k+2]);
      rising_total[3][k]  <= first_rise + second_rise;
      falling_total[0][k] <= TOTAL_W'(downward[k]);
      falling_total[1][k] <= first_fall;
      falling_total[2][k] <= first_fall + TOTAL_W'(downward[k+2]);
      falling_total[3][k] <= first_fall + second_fall;
      for (int l = 0; l < RUN; l++) begin
        logic unclear_rise, unclear_fall, folded_rise, folded_fall, whole;
        unclear_rise = 1'b0;
        unclear_fall = 1'b0;
        folded_rise = 1'b0;
        folded_fall = 1'b0;
        whole = 1'b1;
        for (int j = 0; j <= l; j++) begin
          folded_rise |= combined_q[k+j] <= -FOLDED && combined_q[k+j] > -EDGE;
          folded_fall |= combined_q[k+j] >= FOLDED && combined_q[k+j] < EDGE;
          unclear_rise |= combined_q[k+j] <= -FOLDED || combined_q[k+j] >= EDGE;
          unclear_fall |= combined_q[k+j] >= FOLDED || combined_q[k+j] <= -EDGE;
          whole &= both_usable_q[k+j];
        end
        unclear_rise_run[l][k] <= unclear_rise;
        unclear_fall_run[l][k] <= unclear_fall;
        folded_rise_run[l][k] <= folded_rise;
        folded_fall_run[l][k] <= folded_fall;
        whole_run[l][k] <= whole;
      end
      leans_up[k]   <= combined_q[k] >= LEAN || combined_q[k] <= -FOLDED || apart_q[k];
      leans_down[k] <= combined_q[k] <= -LEAN || combined_q[k] >= FOLDED || apart_q[k];
    end
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LEVEL_LANES; i++) begin
        logic [RESIDUAL_W-1:0] magnitude;
        magnitude = residual_q[p][i] < 0 ? RESIDUAL_W'(-residual_q[p][i]) : RESIDUAL_W'(residual_q[p][i]);
        capped_run[p][i] <= magnitude > RESIDUAL_W'((1 << CAP_W) - 1) ? CAP_W'((1 << CAP_W) - 1)
            : CAP_W'(magnitude);
      end
      level_usable_run[p] <= &level_usable_q[p] && !quiet_q[p];
    end
    step_run <= step;
  end

  // Limits from the sum of both levels after the valid block two before this one, as for the
  // excursion level. They are registered and serve the next valid block, to keep the multiplies out
  // of the compare cycle.
  always_comb begin
    logic [BOTH_W-1:0] both_levels;
    both_levels = '0;
    for (int p = 0; p < POLS; p++) begin
      both_levels += BOTH_W'(update_valid ? level[p][LEVEL_W-1:LEVEL_SHIFT] : level_before[p][LEVEL_W-1:LEVEL_SHIFT]);
    end
    for (int l = 0; l < RUN; l++) begin
      logic [SCALED_W-1:0] product;
      logic signed [SCALED_W:0] scaled;
      product = SCALED_W'(both_levels) * SCALED_W'(SCALE[l]);
      scaled  = $signed({1'b0, product >> 6}) - $signed((SCALED_W + 1)'(OFFSET[l]));
      if (setting_unsettled || scaled > $signed((SCALED_W + 1)'(CEILING))) limit[l] = CEILING;
      else if (scaled < $signed((SCALED_W + 1)'(FLOORS[l]))) limit[l] = FLOORS[l];
      else limit[l] = LIMIT_W'(scaled);
      limit_now[l] = setting_unsettled ? CEILING : limit_q[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q <= {RUN{CEILING}};
    end else if (valid_run) begin
      limit_q <= limit;
    end
  end

  // Runs that reach their limit. A run is a source of its sign, marked at its last symbol, when none of
  // its values was folded into that sum or lies EDGE or more the other way, and a run of the other sign
  // that starts within ECHO symbols after a source is left out, because the earlier estimate of its
  // symbols has followed a returning excursion. A folded value would let a clean 32 degree symbol mark
  // a source of the wrong sign, which then drops the excursion's own runs. A run of the source's own
  // sign with a value folded into its sum from below EDGE is left out too when it starts SAME_GAP or
  // more symbols after the source, since at N = 2 the echo of a 60 degree excursion reaches the fold.
  // Nearer runs and values at EDGE or beyond stay, because the shaping and the noise scatter an
  // excursion's own symbols across the half period.
  always_comb begin
    source_rise = '0;
    source_fall = '0;
    source_rise[MARKS-1:0] = previous_source_rise;
    source_fall[MARKS-1:0] = previous_source_fall;
    for (int l = 0; l < RUN; l++) begin
      for (int k = 0; k < LANES; k++) begin
        raw_rise[l][k] = whole_run[l][k] && rising_total[l][k] >= $signed({1'b0, limit_now[l]});
        raw_fall[l][k] = whole_run[l][k] && falling_total[l][k] <= -$signed({1'b0, limit_now[l]});
        source_rise[ECHO+k+l] |= raw_rise[l][k] && !unclear_rise_run[l][k];
        source_fall[ECHO+k+l] |= raw_fall[l][k] && !unclear_fall_run[l][k];
      end
    end
    for (int k = 0; k < LANES; k++) begin
      echo_of_rise[k] = |source_rise[k+:ECHO];
      echo_of_fall[k] = |source_fall[k+:ECHO];
      late_rise[k] = |source_rise[k+:ECHO-SAME_GAP+1];
      late_fall[k] = |source_fall[k+:ECHO-SAME_GAP+1];
    end
    for (int l = 0; l < RUN; l++) begin
      rise[l][RUN-2:0] = previous_rise[l];
      fall[l][RUN-2:0] = previous_fall[l];
      for (int k = 0; k < LANES; k++) begin
        rise[l][k+RUN-1] = raw_rise[l][k] && !echo_of_fall[k]
            && !(late_rise[k] && folded_rise_run[l][k]);
        fall[l][k+RUN-1] = raw_fall[l][k] && !echo_of_rise[k]
            && !(late_fall[k] && folded_fall_run[l][k]);
      end
    end
    for (int i = 0; i < LANES; i++) begin
      any_rise[i] = 1'b0;
      any_fall[i] = 1'b0;
      for (int l = 0; l < RUN; l++) begin
        for (int j = 0; j <= l; j++) begin
          any_rise[i] |= rise[l][i+RUN-1-j];
          any_fall[i] |= fall[l][i+RUN-1-j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_source_rise <= '0;
      previous_source_fall <= '0;
      previous_rise <= '0;
      previous_fall <= '0;
    end else if (valid_run) begin
      previous_source_rise <= source_rise[LANES+:MARKS];
      previous_source_fall <= source_fall[LANES+:MARKS];
      for (int l = 0; l < RUN; l++) begin
        previous_rise[l] <= rise[l][LANES+RUN-2-:RUN-1];
        previous_fall[l] <= fall[l][LANES+RUN-2-:RUN-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        step_out[p][i] <= step_run[p][i] || (leans_up[i] && any_rise[i]) || (leans_down[i] && any_fall[i]);
      end
    end
  end

  // Level of the capped residuals of lanes 0 to 7
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      capped_total[p] = '0;
      for (int i = 0; i < LEVEL_LANES; i++) begin
        capped_total[p] += SUM_W'(capped_run[p][i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    capped_total_q <= capped_total;
    update_q <= level_usable_run;
    restart_q <= setting_changed;
  end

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
          level[p] <= level[p] + LEVEL_W'(capped_total_q[p]) - (level[p] >> LEVEL_SHIFT);
        end
      end
    end
  end

endmodule
