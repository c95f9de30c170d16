// Cubic Farrow interpolator for one point of one lane, all four ADC lanes at once. It picks four taps
// from a 7-sample window, forms the Catmull-Rom coefficients and evaluates them at mu with the powers of
// mu computed alongside, six stages from window to sample.
module scv_timing_farrow
  import scv_pkg::*;
  import scv_timing_pkg::*;
(
    input logic clk,
    input logic [TAP_SPAN-1:0][ADC_LANES-1:0][SAMPLE_W-1:0] window,
    input logic [TAP_SPAN-1:0][ADC_LANES-1:0] window_sat,
    input logic [TAP_SPAN-1:0] window_low,
    input logic [1:0] select,
    input logic [MU_W-1:0] mu,
    output logic [ADC_LANES-1:0][SAMPLE_W-1:0] sample,
    output logic [ADC_LANES-1:0] sat,
    output logic low_power
);

  localparam int TAPS = 4;
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int EDGE_W = SAMPLE_W + 2;
  localparam int COEF_W = SAMPLE_W + 4;
  localparam int ACC_W = COEF_W + MU_W + 4;
  localparam int FLAG_STAGES = 6;
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) <<< MU_W;
  localparam logic signed [ACC_W-1:0] SAMPLE_HIGH = ACC_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [ACC_W-1:0] SAMPLE_LOW = -ACC_W'(2 ** (SAMPLE_W - 1));

  logic signed [SAMPLE_W-1:0] tap_1[TAPS][ADC_LANES];
  logic [MU_W-1:0] mu_1;
  logic [MU_W-1:0] mu_square_1;

  logic signed [SAMPLE_W-1:0] c0_2[ADC_LANES];
  logic signed [DIFF_W-1:0] c1_2[ADC_LANES];
  logic signed [DIFF_W-1:0] outer_2[ADC_LANES];
  logic signed [DIFF_W-1:0] inner_2[ADC_LANES];
  logic signed [EDGE_W-1:0] edge_2[ADC_LANES];
  logic [MU_W-1:0] mu_2;
  logic [MU_W-1:0] mu_square_2;
  logic [MU_W-1:0] mu_cube_2;

  logic signed [SAMPLE_W-1:0] c0_3[ADC_LANES];
  logic signed [DIFF_W-1:0] c1_3[ADC_LANES];
  logic signed [COEF_W-1:0] c2_3[ADC_LANES];
  logic signed [COEF_W-1:0] c3_3[ADC_LANES];
  logic [MU_W-1:0] mu_3;
  logic [MU_W-1:0] mu_square_3;
  logic [MU_W-1:0] mu_cube_3;

  logic signed [ACC_W-1:0] product0_4[ADC_LANES];
  logic signed [ACC_W-1:0] product1_4[ADC_LANES];
  logic signed [ACC_W-1:0] product2_4[ADC_LANES];
  logic signed [ACC_W-1:0] product3_4[ADC_LANES];

  logic signed [ACC_W-1:0] upper_5[ADC_LANES];
  logic signed [ACC_W-1:0] lower_5[ADC_LANES];

  logic [ADC_LANES-1:0] sat_delay[FLAG_STAGES];
  logic low_delay[FLAG_STAGES];

  // Tap select and mu squared
  always_ff @(posedge clk) begin
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int lane = 0; lane < ADC_LANES; lane++) begin
        tap_1[tap][lane] <= $signed(window[int'(select)+tap][lane]);
      end
    end
    mu_1 <= mu;
    mu_square_1 <= MU_W'((2 * MU_W)'(mu) * (2 * MU_W)'(mu) >> MU_W);
  end

  // Main-tap flags
  always_ff @(posedge clk) begin
    sat_delay[0] <= window_sat[int'(select)+1] | window_sat[int'(select)+2];
    low_delay[0] <= window_low[int'(select)+1] | window_low[int'(select)+2];
    for (int stage = 1; stage < FLAG_STAGES; stage++) begin
      sat_delay[stage] <= sat_delay[stage-1];
      low_delay[stage] <= low_delay[stage-1];
    end
  end

  assign sat = sat_delay[FLAG_STAGES-1];
  assign low_power = low_delay[FLAG_STAGES-1];

  // Tap differences and mu cubed
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      c0_2[lane] <= tap_1[1][lane];
      c1_2[lane] <= DIFF_W'(tap_1[2][lane]) - DIFF_W'(tap_1[0][lane]);
      outer_2[lane] <= DIFF_W'(tap_1[3][lane]) - DIFF_W'(tap_1[0][lane]);
      inner_2[lane] <= DIFF_W'(tap_1[1][lane]) - DIFF_W'(tap_1[2][lane]);
      edge_2[lane] <= (EDGE_W'(tap_1[0][lane]) <<< 1) - EDGE_W'(tap_1[3][lane]) -
          EDGE_W'(tap_1[1][lane]);
    end
    mu_2 <= mu_1;
    mu_square_2 <= mu_square_1;
    mu_cube_2 <= MU_W'((2 * MU_W)'(mu_square_1) * (2 * MU_W)'(mu_1) >> MU_W);
  end

  // Coefficients
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      c0_3[lane] <= c0_2[lane];
      c1_3[lane] <= c1_2[lane];
      c2_3[lane] <= COEF_W'(edge_2[lane]) - (COEF_W'(inner_2[lane]) <<< 2);
      c3_3[lane] <= COEF_W'(outer_2[lane]) + COEF_W'(inner_2[lane]) + (COEF_W'(inner_2[lane]) <<< 1);
    end
    mu_3 <= mu_2;
    mu_square_3 <= mu_square_2;
    mu_cube_3 <= mu_cube_2;
  end

  // Products
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      product0_4[lane] <= ACC_W'(c0_3[lane]) <<< (MU_W + 1);
      product1_4[lane] <= ACC_W'(c1_3[lane]) * $signed({1'b0, mu_3});
      product2_4[lane] <= ACC_W'(c2_3[lane]) * $signed({1'b0, mu_square_3});
      product3_4[lane] <= ACC_W'(c3_3[lane]) * $signed({1'b0, mu_cube_3});
    end
  end

  // Partial sums
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      upper_5[lane] <= product3_4[lane] + product2_4[lane];
      lower_5[lane] <= product1_4[lane] + product0_4[lane] + ROUND;
    end
  end

  // Final sum, scale and saturate
  always_ff @(posedge clk) begin
    logic signed [ACC_W-1:0] total;
    logic signed [ACC_W-1:0] scaled;
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      total  = upper_5[lane] + lower_5[lane];
      scaled = total >>> (MU_W + 1);
      if (scaled > SAMPLE_HIGH) begin
        sample[lane] <= SAMPLE_HIGH[SAMPLE_W-1:0];
      end else if (scaled < SAMPLE_LOW) begin
        sample[lane] <= SAMPLE_LOW[SAMPLE_W-1:0];
      end else begin
        sample[lane] <= scaled[SAMPLE_W-1:0];
      end
    end
  end

endmodule
