// Second-order timing loop and lock detector. Each error from the detector moves a proportional and an
// integral path, and their sum is the step offset of the NCO. Gains are shifts set by timing_gain and
// normalized by the gain target, because the detector output goes with the amplitude squared. The
// proportional gain is raised with the rate mode while the loop acquires, so that it pulls in within
// the same cycles in every mode, and returns to its full-rate value once the loop tracks.
module scv_timing_loop
  import scv_pkg::*;
  import scv_timing_pkg::*;
#(
    parameter int ADC_PAR = 128
) (
    input logic clk,
    input logic rst_n,
    input logic error_valid,
    input logic signed [ERROR_W-1:0] error,
    input logic [ERROR_W-1:0] spread,
    input logic [3:0] timing_gain,
    input logic [7:0] agc_target,
    input scv_rate_e rate,
    input logic timing_run,
    input logic hold,
    input logic cold_start,
    input logic warm_start,
    input logic snapshot,
    input logic promote,
    output logic signed [STEP_W-1:0] step,
    output logic timing_locked
);

  localparam int NOMINAL = ADC_PAR / 2;
  localparam int SHIFT_BASE = 2 * $clog2(NOMINAL) + 5;
  localparam int SCALED_W = ERROR_W + ERROR_SCALE;
  localparam int SHIFT_W = 6;
  localparam int COUNTER_W = $clog2(LOCK_WINDOW);
  localparam int SUM_W = ERROR_W + COUNTER_W + 1;
  localparam int COMPARE_W = SUM_W + LOCK_SHIFT + 2;
  localparam logic signed [INTEG_W-1:0] INTEG_LIMIT = INTEG_W'(STEP_LIMIT) <<< INTEG_GUARD;
  localparam logic signed [SCALED_W-1:0] STEP_HIGH = SCALED_W'(STEP_LIMIT);

  logic run;
  logic tracking;
  logic [1:0] rate_code;
  logic [1:0] prop_rate;
  logic signed [SHIFT_W+1:0] target_shift;
  logic signed [SHIFT_W+1:0] prop_shift_raw;
  logic signed [SHIFT_W+1:0] integ_shift_raw;
  logic [SHIFT_W-1:0] prop_shift;
  logic [SHIFT_W-1:0] integ_shift;
  logic signed [SCALED_W-1:0] scaled_error;

  logic update_1;
  logic signed [SCALED_W-1:0] prop_1;
  logic signed [SCALED_W-1:0] inc_1;
  logic update_2;
  logic signed [SCALED_W-1:0] prop_2;
  logic signed [INTEG_W-1:0] integ;
  logic signed [INTEG_W-1:0] saved_integ;

  logic [COUNTER_W-1:0] window_count;
  logic [COUNTER_W-1:0] window_last;
  logic window_done;
  logic last_pass;
  logic signed [SUM_W-1:0] error_sum;
  logic [SUM_W-1:0] spread_sum;

  assign run = timing_run && !hold && !cold_start && !warm_start;

  // Tracking state, from the first lock after a start until the next start. A lock detector that
  // drops in lock must not bring back the acquisition gain, whose jitter would keep it dropping.
  always_ff @(posedge clk) begin
    if (!rst_n || cold_start || warm_start) begin
      tracking <= 1'b0;
    end else if (timing_locked) begin
      tracking <= 1'b1;
    end
  end

  // Gain shifts. Only the proportional gain is raised with the rate mode, and only until the loop tracks.
  assign rate_code = (rate == RATE_FULL) ? 2'd0 : (rate == RATE_HALF) ? 2'd1 : 2'd2;
  assign prop_rate = tracking ? 2'd0 : rate_code;
  assign target_shift = (SHIFT_W + 2)'(gain_shift(agc_target));
  assign prop_shift_raw = (SHIFT_W + 2)'(SHIFT_BASE) - (SHIFT_W + 2)'(timing_gain) -
      (SHIFT_W + 2)'(prop_rate) + target_shift;
  assign integ_shift_raw = (SHIFT_W + 2)'(SHIFT_BASE + 5) - ((SHIFT_W + 2)'(timing_gain) <<< 1) +
      target_shift;
  assign prop_shift = prop_shift_raw[SHIFT_W+1] ? '0 : SHIFT_W'(prop_shift_raw);
  assign integ_shift = integ_shift_raw[SHIFT_W+1] ? '0 : SHIFT_W'(integ_shift_raw);
  assign scaled_error = SCALED_W'(error) <<< ERROR_SCALE;

  // Proportional and integral terms
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_1 <= 1'b0;
    end else begin
      update_1 <= error_valid && run;
    end
  end

  always_ff @(posedge clk) begin
    prop_1 <= scaled_error >>> prop_shift;
    inc_1  <= scaled_error >>> integ_shift;
  end

  // Integrator
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_2 <= 1'b0;
      integ <= '0;
    end else if (cold_start) begin
      update_2 <= 1'b0;
      integ <= '0;
    end else if (warm_start) begin
      update_2 <= 1'b0;
      integ <= saved_integ;
    end else begin
      update_2 <= update_1;
      if (update_1) begin
        logic signed [SCALED_W:0] integ_sum;
        integ_sum = (SCALED_W + 1)'(integ) + (SCALED_W + 1)'(inc_1);
        if (integ_sum > (SCALED_W + 1)'(INTEG_LIMIT)) begin
          integ <= INTEG_LIMIT;
        end else if (integ_sum < -(SCALED_W + 1)'(INTEG_LIMIT)) begin
          integ <= -INTEG_LIMIT;
        end else begin
          integ <= INTEG_W'(integ_sum);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    prop_2 <= prop_1;
  end

  // Saved integrator for a warm start. Only rst_n clears it, a cold start leaves it.
  scv_saved_state #(
      .WIDTH(INTEG_W)
  ) u_saved (
      .clk     (clk),
      .rst_n   (rst_n),
      .snapshot(snapshot),
      .promote (promote),
      .live    (integ),
      .saved   (saved_integ)
  );

  // Step offset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else if (cold_start) begin
      step <= '0;
    end else if (warm_start) begin
      step <= STEP_W'(saved_integ >>> INTEG_GUARD);
    end else if (update_2) begin
      logic signed [SCALED_W-1:0] step_sum;
      step_sum = SCALED_W'(integ >>> INTEG_GUARD) + prop_2;
      if (step_sum > STEP_HIGH) begin
        step <= STEP_W'(STEP_LIMIT);
      end else if (step_sum < -STEP_HIGH) begin
        step <= -STEP_W'(STEP_LIMIT);
      end else begin
        step <= STEP_W'(step_sum);
      end
    end
  end

  // Lock windows of 32 cycles of continuous input in every mode, but of no fewer than
  // LOCK_SYMBOLS symbols, which in a small build keeps the full-rate window in every mode
  localparam int MIN_WINDOW = LOCK_SYMBOLS / NOMINAL;
  localparam int WINDOW_HALF = (LOCK_WINDOW / 2 > MIN_WINDOW) ? LOCK_WINDOW / 2 : MIN_WINDOW;
  localparam int WINDOW_QUARTER = (LOCK_WINDOW / 4 > MIN_WINDOW) ? LOCK_WINDOW / 4 : MIN_WINDOW;

  always_comb begin
    case (rate_code)
      2'd0: window_last = COUNTER_W'(LOCK_WINDOW - 1);
      2'd1: window_last = COUNTER_W'(WINDOW_HALF - 1);
      default: window_last = COUNTER_W'(WINDOW_QUARTER - 1);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      window_count <= '0;
      window_done <= 1'b0;
      error_sum <= '0;
      spread_sum <= '0;
    end else if (warm_start) begin
      window_count <= '0;
      window_done <= 1'b0;
      error_sum <= '0;
      spread_sum <= '0;
    end else if (error_valid && run) begin
      window_count <= (window_count == window_last) ? '0 : window_count + 1'b1;
      window_done <= window_count == window_last;
      error_sum <= (window_done ? '0 : error_sum) + SUM_W'(error);
      spread_sum <= (window_done ? '0 : spread_sum) + SUM_W'(spread);
    end else begin
      window_done <= 1'b0;
      if (window_done) begin
        error_sum  <= '0;
        spread_sum <= '0;
      end
    end
  end

  // Lock decision with two windows of hysteresis
  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      last_pass <= 1'b0;
      timing_locked <= 1'b0;
    end else if (warm_start) begin
      last_pass <= 1'b0;
      timing_locked <= 1'b0;
    end else if (window_done) begin
      logic signed [COMPARE_W-1:0] scaled_sum;
      logic signed [COMPARE_W-1:0] margin_low;
      logic signed [COMPARE_W-1:0] margin_high;
      logic pass;
      scaled_sum = COMPARE_W'(error_sum) <<< LOCK_SHIFT;
      margin_low = COMPARE_W'(spread_sum) - scaled_sum;
      margin_high = COMPARE_W'(spread_sum) + scaled_sum;
      pass = !margin_low[COMPARE_W-1] && !margin_high[COMPARE_W-1];
      last_pass <= pass;
      if (pass && last_pass) begin
        timing_locked <= 1'b1;
      end else if (!pass && !last_pass) begin
        timing_locked <= 1'b0;
      end
    end
  end

endmodule
