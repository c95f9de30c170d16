// Lean rule for short carrier excursions. Every symbol is compared with the estimate nine symbols
// back, whose window has not reached it, and the residuals are summed over runs of four symbols. A
// run whose sum reaches the limit raises the step flag on those of its symbols that lean its way,
// unless it follows a run of the other sign, as the symbols after a returning excursion do. The
// limit is a multiple of a level of the capped residuals, kept like the excursion level.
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
  localparam int FOLDED_W = RESIDUAL_W + 1;
  localparam int PAIR_W = FOLDED_W + 1;
  localparam int TOTAL_W = FOLDED_W + 2;
  localparam int LEVEL_SHIFT = $clog2(1024 / LANES);
  localparam int LEVEL_W = 10 + LEVEL_SHIFT;
  localparam int LEVEL_LANES = 8;
  localparam int CAP_W = 7;
  localparam int SUM_W = CAP_W + $clog2(LEVEL_LANES);
  localparam int LIMIT_W = 10;
  localparam logic [LIMIT_W-1:0] FLOOR = 320;
  localparam logic [LIMIT_W-1:0] CEILING = 896;
  localparam logic signed [RESIDUAL_W-1:0] LEAN = 96;
  localparam logic signed [RESIDUAL_W-1:0] FOLDED = 232;
  localparam int ECHO = 20;

  logic [POLS-1:0][REFERENCES-1:0][FRACTION_W-1:0] previous;
  logic [POLS-1:0][REFERENCES-1:0] previous_usable;
  logic signed [RESIDUAL_W-1:0] residual[POLS][SYMBOLS];
  logic signed [RESIDUAL_W-1:0] residual_q[POLS][SYMBOLS];
  logic [POLS-1:0][SYMBOLS-1:0] usable, usable_q;
  logic [POLS-1:0] quiet_q;
  logic valid_q, valid_run, update_valid;
  logic signed [FOLDED_W-1:0] upward[POLS][SYMBOLS];
  logic signed [FOLDED_W-1:0] downward[POLS][SYMBOLS];
  logic signed [TOTAL_W-1:0] rising_total[POLS][LANES];
  logic signed [TOTAL_W-1:0] falling_total[POLS][LANES];
  logic [POLS-1:0][LANES-1:0] whole_run, rising_run, falling_run;
  logic [POLS-1:0][LANES-1:0] rising_folded_run, falling_folded_run;
  logic [POLS-1:0][LANES-1:0] raw_rise, raw_fall;
  logic [POLS-1:0][ECHO-1:0] previous_source_rise, previous_source_fall;
  logic [POLS-1:0][LANES+ECHO-1:0] source_rise, source_fall;
  logic [POLS-1:0][LIMIT_W-1:0] limit_q, limit_now;
  logic [POLS-1:0][LEVEL_LANES-1:0][CAP_W-1:0] capped_run;
  logic [POLS-1:0] level_usable_run;
  logic [POLS-1:0][LANES-1:0] step_run;
  logic [POLS-1:0][RUN-2:0] previous_rise, previous_fall;
  logic [POLS-1:0][LANES+RUN-2:0] rise, fall;
  logic [POLS-1:0][LEVEL_W-1:0] level, level_before;
  logic [POLS-1:0][LIMIT_W-1:0] limit;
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
        usable[p][i] = psi_clean[p][i] && earlier_usable;
      end
    end
  end

  always_ff @(posedge clk) begin
    residual_q <= residual;
    usable_q <= usable;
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

  // Run sums in both directions, own lean and capped residuals. A symbol pushed past the decision
  // boundary folds to the far side, so each direction takes a residual of FOLDED or more the other way
  // as its own, one period on.
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < SYMBOLS; i++) begin
        upward[p][i] = residual_q[p][i] <= -FOLDED ? {1'b0, residual_q[p][i]} : FOLDED_W'(residual_q[p][i]);
        downward[p][i] = residual_q[p][i] >= FOLDED ? {1'b1, residual_q[p][i]} : FOLDED_W'(residual_q[p][i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        logic signed [PAIR_W-1:0] first_rise, second_rise, first_fall, second_fall;
        first_rise = PAIR_W'(upward[p][k]) + PAIR_W'(upward[p][k+1]);
        second_rise = PAIR_W'(upward[p][k+2]) + PAIR_W'(upward[p][k+3]);
        first_fall = PAIR_W'(downward[p][k]) + PAIR_W'(downward[p][k+1]);
        second_fall = PAIR_W'(downward[p][k+2]) + PAIR_W'(downward[p][k+3]);
        rising_total[p][k] <= TOTAL_W'(first_rise) + TOTAL_W'(second_rise);
        falling_total[p][k] <= TOTAL_W'(first_fall) + TOTAL_W'(second_fall);
        rising_folded_run[p][k] <= residual_q[p][k] <= -FOLDED || residual_q[p][k+1] <= -FOLDED
            || residual_q[p][k+2] <= -FOLDED || residual_q[p][k+3] <= -FOLDED;
        falling_folded_run[p][k] <= residual_q[p][k] >= FOLDED || residual_q[p][k+1] >= FOLDED
            || residual_q[p][k+2] >= FOLDED || residual_q[p][k+3] >= FOLDED;
        whole_run[p][k] <= &usable_q[p][k+:RUN];
        rising_run[p][k] <= residual_q[p][k] >= LEAN || residual_q[p][k] <= -FOLDED;
        falling_run[p][k] <= residual_q[p][k] <= -LEAN || residual_q[p][k] >= FOLDED;
      end
      for (int i = 0; i < LEVEL_LANES; i++) begin
        logic [RESIDUAL_W-1:0] magnitude;
        magnitude = residual_q[p][i] < 0 ? RESIDUAL_W'(-residual_q[p][i]) : RESIDUAL_W'(residual_q[p][i]);
        capped_run[p][i] <= magnitude > RESIDUAL_W'((1 << CAP_W) - 1) ? CAP_W'((1 << CAP_W) - 1)
            : CAP_W'(magnitude);
      end
      level_usable_run[p] <= &usable_q[p][LEVEL_LANES-1:0] && !quiet_q[p];
    end
    step_run <= step;
  end

  // Limit from the level after the valid block two before this one, as for the excursion level. It
  // is registered and serves the next valid block, to keep the multiply out of the compare cycle.
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      logic [LEVEL_W-LEVEL_SHIFT-1:0] source;
      logic [LEVEL_W-LEVEL_SHIFT+6:0] scaled;
      source = update_valid ? level[p][LEVEL_W-1:LEVEL_SHIFT] : level_before[p][LEVEL_W-1:LEVEL_SHIFT];
      // 104 = 64 + 32 + 8
      scaled = ((LEVEL_W - LEVEL_SHIFT + 7)'(source) << 6) + ((LEVEL_W - LEVEL_SHIFT + 7)'(source) << 5)
          + ((LEVEL_W - LEVEL_SHIFT + 7)'(source) << 3);
      if (setting_unsettled || (scaled >> 6) > (LEVEL_W - LEVEL_SHIFT + 7)'(CEILING)) limit[p] = CEILING;
      else if ((scaled >> 6) < (LEVEL_W - LEVEL_SHIFT + 7)'(FLOOR)) limit[p] = FLOOR;
      else limit[p] = LIMIT_W'(scaled >> 6);
      limit_now[p] = setting_unsettled ? CEILING : limit_q[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q <= {POLS{CEILING}};
    end else if (valid_run) begin
      limit_q <= limit;
    end
  end

  // Runs that reach the limit. A run within ECHO runs after one of the other sign is left out,
  // because the earlier estimate of its symbols has followed a returning excursion. Only a run that
  // fired one way without a folded residual tells the direction.
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      source_rise[p][ECHO-1:0] = previous_source_rise[p];
      source_fall[p][ECHO-1:0] = previous_source_fall[p];
      for (int k = 0; k < LANES; k++) begin
        raw_rise[p][k] = whole_run[p][k] && rising_total[p][k] >= $signed({2'b00, limit_now[p]});
        raw_fall[p][k] = whole_run[p][k] && falling_total[p][k] <= -$signed({2'b00, limit_now[p]});
        source_rise[p][ECHO+k] = raw_rise[p][k] && !raw_fall[p][k] && !rising_folded_run[p][k];
        source_fall[p][ECHO+k] = raw_fall[p][k] && !raw_rise[p][k] && !falling_folded_run[p][k];
      end
      rise[p][RUN-2:0] = previous_rise[p];
      fall[p][RUN-2:0] = previous_fall[p];
      for (int k = 0; k < LANES; k++) begin
        rise[p][k+RUN-1] = raw_rise[p][k] && !(|source_fall[p][k+:ECHO]);
        fall[p][k+RUN-1] = raw_fall[p][k] && !(|source_rise[p][k+:ECHO]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_source_rise <= '0;
      previous_source_fall <= '0;
    end else if (valid_run) begin
      for (int p = 0; p < POLS; p++) begin
        previous_source_rise[p] <= source_rise[p][LANES+:ECHO];
        previous_source_fall[p] <= source_fall[p][LANES+:ECHO];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_rise <= '0;
      previous_fall <= '0;
    end else if (valid_run) begin
      for (int p = 0; p < POLS; p++) begin
        previous_rise[p] <= rise[p][LANES+RUN-2-:RUN-1];
        previous_fall[p] <= fall[p][LANES+RUN-2-:RUN-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        step_out[p][i] <= step_run[p][i] || (rising_run[p][i] && |rise[p][i+:RUN])
            || (falling_run[p][i] && |fall[p][i+:RUN]);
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
