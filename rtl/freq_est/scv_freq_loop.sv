// Second-order frequency loop. Every mean increment adds a proportional term to the NCO frequency
// and an integral term to the Doppler-rate register, and the rate is added to the frequency in every
// cycle, so the loop is defined in cycles. Gains scale with the block cadence of the rate mode.
module scv_freq_loop
  import scv_pkg::*;
  import scv_freq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic error_valid,
    input logic signed [ERROR_W-1:0] error,

    input logic [3:0] freq_gain,
    input scv_rate_e rate,
    input logic freq_run,
    input logic hold,
    input logic cold_start,

    input logic load,
    input logic [FREQ_W-1:0] load_freq,
    input logic warm_start,
    input logic warm_load,
    input logic [LOOP_W-1:0] warm_frequency,
    input logic [RATE_W-1:0] warm_doppler,
    input logic [AVERAGE_W-1:0] warm_average,

    output logic signed [LOOP_W-1:0] frequency,
    output logic signed [RATE_W-1:0] doppler,
    output logic signed [AVERAGE_W-1:0] rate_average,
    output logic [NCO_W-1:0] nco_freq,
    output logic [FREQ_W-1:0] freq_offset,
    output logic freq_locked
);

  localparam int WIDE_W = ERROR_W + ERROR_TO_LOOP;
  localparam logic signed [RATE_W-1:0] RATE_READ_MAX = (RATE_W'(1) <<< (FREQ_W - 1)) - 1;
  localparam logic signed [RATE_W-1:0] RATE_READ_MIN = -(RATE_W'(1) <<< (FREQ_W - 1));
  localparam logic signed [LOCK_W-1:0] LOCK_LIMIT = LOCK_W'(LOCK_THRESHOLD);
  localparam logic signed [LOCK_W-1:0] UNLOCK_LIMIT = LOCK_W'(UNLOCK_THRESHOLD);

  logic run;
  logic [5:0] gain;
  logic [5:0] cadence;

  assign run = freq_run && !hold;
  assign gain = (freq_gain < 4'(GAIN_MIN)) ? 6'(GAIN_MIN) : 6'(freq_gain);
  assign cadence = 6'(cadence_log2(rate));

  // Scaled terms
  logic term_valid;
  logic signed [LOOP_W-1:0] proportional;
  logic signed [RATE_W-1:0] integral;
  logic signed [WIDE_W-1:0] error_wide;

  assign error_wide = WIDE_W'(error) <<< ERROR_TO_LOOP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
      proportional <= '0;
      integral <= '0;
    end else begin
      term_valid <= error_valid;
      if (error_valid) begin
        proportional <= LOOP_W'(error_wide >>> (gain - cadence + 6'd2));
        integral <= RATE_W'(error_wide >>> (2 * gain + 6'd3 - cadence));
      end else begin
        proportional <= '0;
        integral <= '0;
      end
    end
  end

  // Rate plus proportional term, a stage ahead of the frequency register
  logic signed [LOOP_W-1:0] update;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update <= '0;
    end else begin
      update <= proportional + LOOP_W'(doppler);
    end
  end

  // The frequency sum is a carry select, because the synthesized 48-bit ripple adder missed the clock.
  localparam int LOW_W = LOOP_W / 2;
  logic [LOW_W:0] sum_low;
  logic [LOOP_W-LOW_W-1:0] sum_high;
  logic [LOOP_W-LOW_W-1:0] sum_high_carry;
  logic [LOOP_W-1:0] sum;

  assign sum_low = {1'b0, frequency[LOW_W-1:0]} + {1'b0, update[LOW_W-1:0]};
  assign sum_high = frequency[LOOP_W-1:LOW_W] + update[LOOP_W-1:LOW_W];
  assign sum_high_carry = frequency[LOOP_W-1:LOW_W] + update[LOOP_W-1:LOW_W] + 1'b1;
  assign sum = {sum_low[LOW_W] ? sum_high_carry : sum_high, sum_low[LOW_W-1:0]};

  // Frequency and Doppler-rate registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frequency <= '0;
      doppler   <= '0;
    end else if (cold_start) begin
      frequency <= '0;
      doppler   <= '0;
    end else if (warm_load) begin
      frequency <= warm_frequency;
      doppler   <= warm_doppler;
    end else if (load) begin
      frequency <= {load_freq, (LOOP_W - FREQ_W)'(0)};
    end else if (run) begin
      frequency <= sum;
      if (term_valid) begin
        doppler <= doppler + integral;
      end
    end
  end

  assign nco_freq = frequency[LOOP_W-1-:NCO_W];
  assign freq_offset = frequency[LOOP_W-1-:FREQ_W];

  // Loop rate in 2^-40 turn per symbol per cycle, saturated, the input of the rate average
  logic signed [RATE_W-1:0] doppler_read;
  logic [FREQ_W-1:0] rate_register;

  assign doppler_read = doppler >>> RATE_READ_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_register <= '0;
    end else if (doppler_read > RATE_READ_MAX) begin
      rate_register <= RATE_READ_MAX[FREQ_W-1:0];
    end else if (doppler_read < RATE_READ_MIN) begin
      rate_register <= RATE_READ_MIN[FREQ_W-1:0];
    end else begin
      rate_register <= doppler_read[FREQ_W-1:0];
    end
  end

  // Rate average for the warm start, updated while locked
  logic signed [AVERAGE_W-1:0] rate_difference;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_difference <= '0;
      rate_average <= '0;
    end else begin
      rate_difference <= $signed({rate_register, AVERAGE_SHIFT'(0)}) - rate_average;
      if (cold_start) begin
        rate_average <= '0;
      end else if (warm_load) begin
        rate_average <= warm_average;
      end else if (freq_locked && run) begin
        rate_average <= rate_average + (rate_difference >>> AVERAGE_SHIFT);
      end
    end
  end

  // Lock detector on a smoothed error
  logic signed [LOCK_W-1:0] lock_error;
  logic signed [LOCK_W-1:0] average;
  logic signed [LOCK_W:0] average_difference;
  logic signed [LOCK_W-1:0] average_step;
  logic average_updated;
  logic in_band;
  logic out_band;
  logic [LOCK_COUNT_W-1:0] lock_count;
  logic [LOCK_COUNT_W-1:0] lock_target;

  assign lock_error = LOCK_W'(error >>> LOCK_ERROR_SHIFT);
  assign average_difference = (LOCK_W + 1)'(lock_error) - (LOCK_W + 1)'(average);
  assign average_step = LOCK_W'(average_difference >>> (6'(LOCK_AVERAGE_SHIFT) - cadence));
  assign lock_target = LOCK_COUNT_W'(LOCK_COUNT >> cadence);
  assign in_band = average < LOCK_LIMIT && average > -LOCK_LIMIT;
  assign out_band = average >= UNLOCK_LIMIT || average <= -UNLOCK_LIMIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      average <= '0;
      average_updated <= 1'b0;
      lock_count <= '0;
      freq_locked <= 1'b0;
    end else if (cold_start || warm_start) begin
      average <= '0;
      average_updated <= 1'b0;
      lock_count <= '0;
      freq_locked <= 1'b0;
    end else begin
      average_updated <= error_valid && run;
      if (error_valid && run) begin
        average <= average + average_step;
      end
      if (!freq_run) begin
        lock_count  <= '0;
        freq_locked <= 1'b0;
      end else if (average_updated) begin
        if (!in_band) begin
          lock_count <= '0;
        end else if (lock_count != lock_target) begin
          lock_count <= lock_count + 1'b1;
        end
        if (out_band) begin
          freq_locked <= 1'b0;
        end else if (in_band && lock_count == lock_target - 1'b1) begin
          freq_locked <= 1'b1;
        end
      end
    end
  end

endmodule
