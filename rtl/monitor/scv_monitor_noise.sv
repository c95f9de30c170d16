// Noise variance and LLR scale of one polarization from the decision error of sampled lanes.
// Each symbol is turned back by its phase estimate, folded into the first quadrant, and its
// components and their squares are summed over a window of valid blocks. The spread of the folded
// components is the noise variance, and the LLR scale is the mean amplitude over that variance.
// The mean amplitude also goes out for the SNR readout.
module scv_monitor_noise
  import scv_pkg::*;
#(
    parameter int MON_LANES   = 4,
    parameter int WINDOW_LOG2 = 8
) (
    input logic clk,
    input logic rst_n,

    input logic valid,
    input logic skip,
    input logic bpsk,
    input logic [MON_LANES-1:0][IQ-1:0][SYM_W-1:0] data,
    input logic [MON_LANES-1:0][PHASE_W-1:0] phase,

    output logic [15:0] noise_var,
    output logic [15:0] signal_amplitude,
    output logic [ 7:0] llr_scale,

    output logic sample_valid,
    output logic [IQ-1:0][SYM_W+1:0] sample
);

  localparam int TRIG_W = 8;
  localparam int TABLE_BITS = 8;
  localparam int ROT_W = SYM_W + 2;
  localparam int PROD_W = ROT_W + TRIG_W + 1;
  localparam int SQUARE_W = 2 * ROT_W;
  localparam int SUM_W = 32;
  localparam int LOG2N = WINDOW_LOG2 + $clog2(MON_LANES);
  localparam int MEAN_FRAC = 8;
  localparam int MEAN_W = ROT_W + MEAN_FRAC;
  localparam int VAR_W = 2 * MEAN_W;
  localparam int POS_W = $clog2(VAR_W);
  localparam int SPLIT_W = MEAN_W / 2;
  localparam int HALF_W = 2 * SPLIT_W;
  localparam int HIGH_W = VAR_W - HALF_W;
  localparam int SQUARE_HIGH_W = 2 * MEAN_W - SPLIT_W;
  localparam int SQUARE_LOW_W = MEAN_W + SPLIT_W;
  localparam logic [7:0] LLR_SCALE_RESET = 8'd32;
  localparam int AMPLITUDE_FRAC = 6;

  // round(127 cos(2 pi k / 256)) for k = 0 to 63; k = 64 gives 0
  localparam logic signed [TRIG_W-1:0] QUARTER_WAVE[64] = '{
      8'sd127,
      8'sd127,
      8'sd127,
      8'sd127,
      8'sd126,
      8'sd126,
      8'sd126,
      8'sd125,
      8'sd125,
      8'sd124,
      8'sd123,
      8'sd122,
      8'sd122,
      8'sd121,
      8'sd120,
      8'sd118,
      8'sd117,
      8'sd116,
      8'sd115,
      8'sd113,
      8'sd112,
      8'sd111,
      8'sd109,
      8'sd107,
      8'sd106,
      8'sd104,
      8'sd102,
      8'sd100,
      8'sd98,
      8'sd96,
      8'sd94,
      8'sd92,
      8'sd90,
      8'sd88,
      8'sd85,
      8'sd83,
      8'sd81,
      8'sd78,
      8'sd76,
      8'sd73,
      8'sd71,
      8'sd68,
      8'sd65,
      8'sd63,
      8'sd60,
      8'sd57,
      8'sd54,
      8'sd51,
      8'sd49,
      8'sd46,
      8'sd43,
      8'sd40,
      8'sd37,
      8'sd34,
      8'sd31,
      8'sd28,
      8'sd25,
      8'sd22,
      8'sd19,
      8'sd16,
      8'sd12,
      8'sd9,
      8'sd6,
      8'sd3
  };

  // round(1024 / M) for the mantissa M = 16 + index
  localparam logic [6:0] RECIP_TABLE[16] = '{
      7'd64,
      7'd60,
      7'd57,
      7'd54,
      7'd51,
      7'd49,
      7'd47,
      7'd45,
      7'd43,
      7'd41,
      7'd39,
      7'd38,
      7'd37,
      7'd35,
      7'd34,
      7'd33
  };

  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [TRIG_W:0] trig_sum_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // Stage 1: phase to cosine and sine
  logic stage1_valid;
  logic stage1_skip;
  logic stage1_bpsk;
  rot_t [MON_LANES-1:0] stage1_re;
  rot_t [MON_LANES-1:0] stage1_im;
  trig_t [MON_LANES-1:0] stage1_cos;
  trig_t [MON_LANES-1:0] stage1_sin_neg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_skip <= skip;
    stage1_bpsk <= bpsk;
    for (int lane = 0; lane < MON_LANES; lane++) begin
      logic [TABLE_BITS-1:0] index;
      index = TABLE_BITS'((phase[lane] + 10'd2) >> (PHASE_W - TABLE_BITS));
      stage1_re[lane] <= ROT_W'($signed(data[lane][RE]));
      stage1_im[lane] <= ROT_W'($signed(data[lane][IM]));
      stage1_cos[lane] <= cos_table(index);
      stage1_sin_neg[lane] <= -cos_table(index - 8'd64);
    end
  end

  // Stage 2: sums of the three-multiplier form
  logic stage2_valid;
  logic stage2_skip;
  logic stage2_bpsk;
  rot_t [MON_LANES-1:0] stage2_re;
  rot_t [MON_LANES-1:0] stage2_im;
  rot_t [MON_LANES-1:0] stage2_sum;
  trig_t [MON_LANES-1:0] stage2_cos;
  trig_sum_t [MON_LANES-1:0] stage2_diff;
  trig_sum_t [MON_LANES-1:0] stage2_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage2_skip <= stage1_skip;
    stage2_bpsk <= stage1_bpsk;
    for (int lane = 0; lane < MON_LANES; lane++) begin
      stage2_re[lane] <= stage1_re[lane];
      stage2_im[lane] <= stage1_im[lane];
      stage2_cos[lane] <= stage1_cos[lane];
      stage2_sum[lane] <= stage1_re[lane] + stage1_im[lane];
      stage2_diff[lane] <= trig_sum_t'(stage1_sin_neg[lane]) - trig_sum_t'(stage1_cos[lane]);
      stage2_total[lane] <= trig_sum_t'(stage1_cos[lane]) + trig_sum_t'(stage1_sin_neg[lane]);
    end
  end

  // Stage 3: three products
  logic stage3_valid;
  logic stage3_skip;
  logic stage3_bpsk;
  prod_t [MON_LANES-1:0] stage3_k1;
  prod_t [MON_LANES-1:0] stage3_k2;
  prod_t [MON_LANES-1:0] stage3_k3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage3_skip <= stage2_skip;
    stage3_bpsk <= stage2_bpsk;
    for (int lane = 0; lane < MON_LANES; lane++) begin
      stage3_k1[lane] <= PROD_W'(stage2_cos[lane] * stage2_sum[lane]);
      stage3_k2[lane] <= PROD_W'(stage2_re[lane] * stage2_diff[lane]);
      stage3_k3[lane] <= PROD_W'(stage2_im[lane] * stage2_total[lane]);
    end
  end

  // Stage 4: rotated symbol, rounded back to symbol scale
  logic stage4_valid;
  logic stage4_skip;
  logic stage4_bpsk;
  rot_t [MON_LANES-1:0] stage4_re;
  rot_t [MON_LANES-1:0] stage4_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage4_valid <= 1'b0;
    end else begin
      stage4_valid <= stage3_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage4_skip <= stage3_skip;
    stage4_bpsk <= stage3_bpsk;
    for (int lane = 0; lane < MON_LANES; lane++) begin
      prod_t rounded_re;
      prod_t rounded_im;
      rounded_re = stage3_k1[lane] - stage3_k3[lane] + prod_t'(64);
      rounded_im = stage3_k1[lane] + stage3_k2[lane] + prod_t'(64);
      stage4_re[lane] <= ROT_W'(rounded_re >>> (TRIG_W - 1));
      stage4_im[lane] <= ROT_W'(rounded_im >>> (TRIG_W - 1));
    end
  end

  // Lane 0 after the rotation, for the histograms
  assign sample_valid = stage4_valid && !stage4_skip;
  assign sample[RE]   = stage4_re[0];
  assign sample[IM]   = stage4_im[0];

  // Stage 5: fold and square
  logic stage5_valid;
  logic stage5_skip;
  logic stage5_bpsk;
  logic [MON_LANES-1:0][ROT_W-1:0] stage5_abs_re;
  logic [MON_LANES-1:0][ROT_W-1:0] stage5_abs_im;
  logic [MON_LANES-1:0][SQUARE_W-1:0] stage5_square_re;
  logic [MON_LANES-1:0][SQUARE_W-1:0] stage5_square_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage5_valid <= 1'b0;
    end else begin
      stage5_valid <= stage4_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage5_skip <= stage4_skip;
    stage5_bpsk <= stage4_bpsk;
    for (int lane = 0; lane < MON_LANES; lane++) begin
      stage5_abs_re[lane] <= stage4_re[lane] < 0 ? -stage4_re[lane] : stage4_re[lane];
      stage5_abs_im[lane] <= stage4_im[lane] < 0 ? -stage4_im[lane] : stage4_im[lane];
      stage5_square_re[lane] <= SQUARE_W'(stage4_re[lane] * stage4_re[lane]);
      stage5_square_im[lane] <= SQUARE_W'(stage4_im[lane] * stage4_im[lane]);
    end
  end

  // Stage 6: per-symbol amplitude and energy; BPSK takes the in-phase part twice
  logic stage6_valid;
  logic [MON_LANES-1:0][ROT_W:0] stage6_amplitude;
  logic [MON_LANES-1:0][SQUARE_W:0] stage6_energy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage6_valid <= 1'b0;
    end else begin
      stage6_valid <= stage5_valid && !stage5_skip;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < MON_LANES; lane++) begin
      stage6_amplitude[lane] <= {1'b0, stage5_abs_re[lane]}
          + {1'b0, stage5_bpsk ? stage5_abs_re[lane] : stage5_abs_im[lane]};
      stage6_energy[lane] <= {1'b0, stage5_square_re[lane]}
          + {1'b0, stage5_bpsk ? stage5_square_re[lane] : stage5_square_im[lane]};
    end
  end

  // Stage 7: sum over lanes
  logic stage7_valid;
  logic [SUM_W-1:0] stage7_amplitude;
  logic [SUM_W-1:0] stage7_energy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage7_valid <= 1'b0;
    end else begin
      stage7_valid <= stage6_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] amplitude;
    logic [SUM_W-1:0] energy;
    amplitude = '0;
    energy = '0;
    for (int lane = 0; lane < MON_LANES; lane++) begin
      amplitude += SUM_W'(stage6_amplitude[lane]);
      energy += SUM_W'(stage6_energy[lane]);
    end
    stage7_amplitude <= amplitude;
    stage7_energy <= energy;
  end

  // Window accumulation
  logic [WINDOW_LOG2-1:0] block_count;
  logic [SUM_W-1:0] sum_amplitude;
  logic [SUM_W-1:0] sum_energy;
  logic window_done;
  logic [SUM_W-1:0] total_amplitude;
  logic [SUM_W-1:0] total_energy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_count <= '0;
      sum_amplitude <= '0;
      sum_energy <= '0;
      window_done <= 1'b0;
    end else begin
      window_done <= 1'b0;
      if (stage7_valid) begin
        block_count <= block_count + 1'b1;
        if (block_count == '1) begin
          sum_amplitude <= '0;
          sum_energy <= '0;
          window_done <= 1'b1;
        end else begin
          sum_amplitude <= sum_amplitude + stage7_amplitude;
          sum_energy <= sum_energy + stage7_energy;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage7_valid && block_count == '1) begin
      total_amplitude <= sum_amplitude + stage7_amplitude;
      total_energy <= sum_energy + stage7_energy;
    end
  end

  // Mean amplitude with 8 fraction bits and mean square with 16; fewer bits on the mean would
  // put its rounding error, times twice the mean, straight into the variance.
  logic mean_valid;
  logic [MEAN_W-1:0] mean;
  logic [VAR_W-1:0] mean_square;
  logic [SQUARE_HIGH_W-1:0] mean_by_high;
  logic [SQUARE_LOW_W-1:0] mean_by_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_valid <= 1'b0;
    end else begin
      mean_valid <= window_done;
    end
  end

  // The square of the mean is taken as two narrow products straight from the window total, and
  // their sum is folded into the subtraction of the next two stages to keep each stage short.
  always_ff @(posedge clk) begin
    logic [MEAN_W-1:0] window_mean;
    window_mean = MEAN_W'(total_amplitude >> (LOG2N + 1 - MEAN_FRAC));
    mean <= window_mean;
    mean_square <= VAR_W'(total_energy) << (2 * MEAN_FRAC - LOG2N - 1);
    mean_by_high <= window_mean * window_mean[MEAN_W-1:SPLIT_W];
    mean_by_low <= window_mean * window_mean[SPLIT_W-1:0];
  end

  // Low half of the variance, and the high half of the square
  logic power_valid;
  logic [MEAN_W-1:0] power_mean;
  logic [HALF_W+1:0] power_low;
  logic [HIGH_W-1:0] power_square_high;
  logic [HIGH_W:0] power_squared_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= mean_valid;
    end
  end

  always_ff @(posedge clk) begin
    power_mean <= mean;
    power_low <= (HALF_W + 2)'(mean_square[HALF_W-1:0]) - (HALF_W + 2)'(mean_by_low[HALF_W-1:0])
        - (HALF_W + 2)'({mean_by_high[SPLIT_W-1:0], SPLIT_W'(0)});
    power_square_high <= mean_square[VAR_W-1:HALF_W];
    power_squared_high <= (HIGH_W + 1)'(mean_by_high[SQUARE_HIGH_W-1:SPLIT_W])
        + (HIGH_W + 1)'(mean_by_low[SQUARE_LOW_W-1:HALF_W]);
  end

  // High half of the variance, clamped at zero
  logic variance_valid;
  logic [MEAN_W-1:0] variance_mean;
  logic [VAR_W-1:0] variance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      variance_valid <= 1'b0;
    end else begin
      variance_valid <= power_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [HIGH_W+1:0] high;
    // The top two bits of power_low carry its borrow, 0, -1 or -2 in units of the low half.
    high = (HIGH_W + 2)'(power_square_high) - (HIGH_W + 2)'(power_squared_high)
        + {{HIGH_W{power_low[HALF_W+1]}}, power_low[HALF_W+1:HALF_W]};
    variance_mean <= power_mean;
    variance <= high[HIGH_W+1] ? '0 : {high[HIGH_W-1:0], power_low[HALF_W-1:0]};
  end

  // Normalize: leading one, five-bit mantissa and its reciprocal
  logic normal_valid;
  logic normal_zero;
  logic [MEAN_W-1:0] normal_mean;
  logic [POS_W-1:0] normal_position;
  logic [6:0] normal_reciprocal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      normal_valid <= 1'b0;
    end else begin
      normal_valid <= variance_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [POS_W-1:0] position;
    logic [3:0] mantissa;
    position = '0;
    for (int bit_index = 0; bit_index < VAR_W; bit_index++) begin
      if (variance[bit_index]) begin
        position = POS_W'(bit_index);
      end
    end
    normal_zero <= variance == '0;
    normal_mean <= variance_mean;
    normal_position <= position;
    mantissa = 4'((variance << (POS_W'(VAR_W - 1) - position)) >> (VAR_W - 5));
    normal_reciprocal <= RECIP_TABLE[mantissa];
  end

  // Mean times the reciprocal mantissa
  logic product_valid;
  logic product_zero;
  logic [POS_W-1:0] product_position;
  logic [MEAN_W+6:0] product;
  localparam int SCALED_W = MEAN_W + 7 + 2 * MEAN_FRAC;
  localparam int SCALE_LOG2 = 9;
  localparam int UNITY = SCALE_LOG2 + MEAN_FRAC - 6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= normal_valid;
    end
  end

  always_ff @(posedge clk) begin
    product_zero <= normal_zero;
    product_position <= normal_position;
    product <= normal_mean * normal_reciprocal;
  end

  // Scale by 2^(11 - position)
  // A right shift stops one bit short, and the next stage adds the rounding bit and drops it, so
  // that the shifter and the rounding add sit in separate stages.
  logic scale_valid;
  logic scale_zero;
  logic scale_round;
  logic [SCALED_W-1:0] scale_shifted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    scale_zero  <= product_zero;
    scale_round <= product_position > POS_W'(UNITY);
    if (product_position <= POS_W'(UNITY)) begin
      scale_shifted <= SCALED_W'(product) << (POS_W'(UNITY) - product_position);
    end else begin
      scale_shifted <= SCALED_W'(product) >> (product_position - POS_W'(UNITY + 1));
    end
  end

  // Round half up and saturate
  logic [SCALED_W-1:0] scaled;

  assign scaled = scale_round ? (scale_shifted + SCALED_W'(1)) >> 1 : scale_shifted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noise_var <= '0;
      signal_amplitude <= '0;
      llr_scale <= LLR_SCALE_RESET;
    end else begin
      if (variance_valid) begin
        noise_var <= (variance >> (2 * MEAN_FRAC)) > VAR_W'(16'hFFFF) ? 16'hFFFF
            : variance[2*MEAN_FRAC+:16];
        signal_amplitude <= (variance_mean >> (MEAN_FRAC - AMPLITUDE_FRAC)) > MEAN_W'(16'hFFFF)
            ? 16'hFFFF : variance_mean[MEAN_FRAC-AMPLITUDE_FRAC+:16];
      end
      if (scale_valid) begin
        llr_scale <= (scale_zero || scaled > SCALED_W'(255)) ? 8'd255 : scaled[7:0];
      end
    end
  end

  // cos(2 pi k / 256) times 127, from a quarter wave
  function automatic trig_t cos_table(input logic [TABLE_BITS-1:0] index);
    logic [5:0] step;
    step = index[5:0];
    case (index[7:6])
      2'd0: return quarter_wave(7'(step));
      2'd1: return -quarter_wave(7'd64 - 7'(step));
      2'd2: return -quarter_wave(7'(step));
      default: return quarter_wave(7'd64 - 7'(step));
    endcase
  endfunction

  function automatic trig_t quarter_wave(input logic [6:0] step);
    return step[6] ? 8'sd0 : QUARTER_WAVE[step[5:0]];
  endfunction

endmodule
