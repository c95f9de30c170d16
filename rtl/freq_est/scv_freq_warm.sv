// Saved loop state of the frequency estimator. A snapshot copies the live frequency, Doppler rate
// and rate average, a promote moves the snapshot into the saved copy, and a warm start extrapolates
// the saved frequency by the clamped average rate over the saved age, within 2.5 GHz, for the loop.
module scv_freq_warm
  import scv_pkg::*;
  import scv_freq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic snapshot,
    input logic promote,
    input logic warm_start,
    input logic cold_start,
    input logic [AGE_W-1:0] saved_age,
    input scv_rate_e rate,

    input logic [LOOP_W-1:0] frequency,
    input logic [RATE_W-1:0] doppler,
    input logic [AVERAGE_W-1:0] average,

    output logic warm_load,
    output logic [LOOP_W-1:0] warm_frequency,
    output logic [RATE_W-1:0] warm_doppler,
    output logic [AVERAGE_W-1:0] warm_average
);

  localparam int BASE_W = LOOP_W - WARM_SHIFT;
  localparam int READ_W = AVERAGE_W - AVERAGE_SHIFT;
  localparam int LIMIT_SHIFT = LOOP_W - WARM_SHIFT - FREQ_W;

  // Snapshot register and saved copy
  logic [LOOP_W-1:0] saved_frequency;
  logic [RATE_W-1:0] saved_doppler;
  logic [AVERAGE_W-1:0] saved_average;

  scv_saved_state #(
      .WIDTH(LOOP_W + RATE_W + AVERAGE_W)
  ) u_saved (
      .clk     (clk),
      .rst_n   (rst_n),
      .snapshot(snapshot),
      .promote (promote),
      .live    ({frequency, doppler, average}),
      .saved   ({saved_frequency, saved_doppler, saved_average})
  );

  // Step valid bits, a cold start cancels the load
  logic [WARM_STEPS:1] step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[WARM_STEPS-1:1] & {(WARM_STEPS - 1) {!cold_start}}, warm_start && !cold_start};
    end
  end

  assign warm_load = step[WARM_STEPS] && !cold_start;

  // Operands: average rate clamped to the Doppler-rate limit, age, base frequency and limit
  logic signed [READ_W-1:0] rate_wide;
  logic signed [READ_W-1:0] rate_limit;
  logic signed [FREQ_W-1:0] rate_read;
  logic [AGE_W-1:0] age;
  logic signed [BASE_W-1:0] base[1:4];
  logic signed [WARM_SUM_W-1:0] limit[1:5];

  assign rate_wide  = READ_W'($signed(saved_average) >>> AVERAGE_SHIFT);
  assign rate_limit = READ_W'(WARM_RATE_LIMIT) <<< cadence_log2(rate);

  always_ff @(posedge clk) begin
    if (rate_wide > rate_limit) begin
      rate_read <= FREQ_W'(rate_limit);
    end else if (rate_wide < -rate_limit) begin
      rate_read <= FREQ_W'(-rate_limit);
    end else begin
      rate_read <= FREQ_W'(rate_wide);
    end
    age <= saved_age;
    base[1] <= BASE_W'($signed(saved_frequency) >>> WARM_SHIFT);
    limit[1] <= WARM_SUM_W'(WARM_LIMIT) <<< (LIMIT_SHIFT + 32'(cadence_log2(rate)));
    if (warm_start) begin
      warm_doppler <= saved_doppler;
      warm_average <= saved_average;
    end
  end

  // Partial products of 12 bits
  logic signed [2*WARM_HALF_W-1:0] product_high;
  logic signed [2*WARM_HALF_W:0] product_cross_rate;
  logic signed [2*WARM_HALF_W:0] product_cross_age;
  logic [2*WARM_HALF_W-1:0] product_low;

  always_ff @(posedge clk) begin
    product_high <= (2 * WARM_HALF_W)'($signed(
        rate_read[FREQ_W-1-:WARM_HALF_W]
    ) * $signed(
        {1'b0, age[AGE_W-1-:WARM_HALF_W]}
    ));
    product_cross_rate <= $signed(
        rate_read[FREQ_W-1-:WARM_HALF_W]
    ) * $signed(
        {1'b0, age[WARM_HALF_W-1:0]}
    );
    product_cross_age <= $signed(
        {1'b0, rate_read[WARM_HALF_W-1:0]}
    ) * $signed(
        {1'b0, age[AGE_W-1-:WARM_HALF_W]}
    );
    product_low <= rate_read[WARM_HALF_W-1:0] * age[WARM_HALF_W-1:0];
    base[2] <= base[1];
    limit[2] <= limit[1];
  end

  // Middle sum, and the outer products side by side
  logic signed [ 2*WARM_HALF_W+1:0] middle;
  logic signed [WARM_PRODUCT_W-1:0] outer;

  always_ff @(posedge clk) begin
    middle <= (2 * WARM_HALF_W + 2)'(product_cross_rate) + (2 * WARM_HALF_W + 2)'(product_cross_age);
    outer <= {product_high, product_low};
    base[3] <= base[2];
    limit[3] <= limit[2];
  end

  // Rate times age, then the base added
  localparam int LOW_W = WARM_SUM_W / 2;
  logic signed [WARM_PRODUCT_W-1:0] drift;
  logic [WARM_SUM_W-1:0] base_wide;
  logic [WARM_SUM_W-1:0] drift_wide;
  logic [LOW_W:0] total_low;
  logic [WARM_SUM_W-LOW_W-1:0] total_high;
  logic [WARM_SUM_W-LOW_W-1:0] total_high_carry;
  logic signed [WARM_SUM_W-1:0] total;

  // The sum is a carry select, because the synthesized 49-bit ripple adder missed the clock.
  assign base_wide = WARM_SUM_W'(base[4]);
  assign drift_wide = WARM_SUM_W'(drift);
  assign total_low = {1'b0, base_wide[LOW_W-1:0]} + {1'b0, drift_wide[LOW_W-1:0]};
  assign total_high = base_wide[WARM_SUM_W-1:LOW_W] + drift_wide[WARM_SUM_W-1:LOW_W];
  assign total_high_carry = base_wide[WARM_SUM_W-1:LOW_W] + drift_wide[WARM_SUM_W-1:LOW_W] + 1'b1;

  always_ff @(posedge clk) begin
    drift <= outer + (WARM_PRODUCT_W'(middle) <<< WARM_HALF_W);
    base[4] <= base[3];
    limit[4] <= limit[3];
    total <= {total_low[LOW_W] ? total_high_carry : total_high, total_low[LOW_W-1:0]};
    limit[5] <= limit[4];
  end

  // Clamp to 2.5 GHz at the active rate
  logic signed [BASE_W-1:0] clamped;

  always_ff @(posedge clk) begin
    if (total > limit[5]) begin
      clamped <= BASE_W'(limit[5]);
    end else if (total < -limit[5]) begin
      clamped <= BASE_W'(-limit[5]);
    end else begin
      clamped <= BASE_W'(total);
    end
  end

  assign warm_frequency = {clamped, WARM_SHIFT'(0)};

endmodule
