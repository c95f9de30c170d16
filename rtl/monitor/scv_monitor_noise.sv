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
    output logic [ 7:0] llr_scale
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
  localparam logic [7:0] LLR_SCALE_RESET = 8'd32;
  localparam int AMPLITUDE_FRAC = 6;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_valid <= 1'b0;
    end else begin
      mean_valid <= window_done;
    end
  end

  always_ff @(posedge clk) begin
    mean <= MEAN_W'(total_amplitude >> (LOG2N + 1 - MEAN_FRAC));
    mean_square <= VAR_W'(total_energy) << (2 * MEAN_FRAC - LOG2N - 1);
  end

  logic power_valid;
  logic [MEAN_W-1:0] power_mean;
  logic [VAR_W-1:0] power_square;
  logic [VAR_W-1:0] power_mean_squared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= mean_valid;
    end
  end

  always_ff @(posedge clk) begin
    power_mean <= mean;
    power_square <= mean_square;
    power_mean_squared <= mean * mean;
  end

  // Variance, clamped at zero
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
    variance_mean <= power_mean;
    variance <= power_square > power_mean_squared ? power_square - power_mean_squared : '0;
  end

  // Normalize: leading one and five-bit mantissa
  logic normal_valid;
  logic normal_zero;
  logic [MEAN_W-1:0] normal_mean;
  logic [POS_W-1:0] normal_position;
  logic [3:0] normal_mantissa;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      normal_valid <= 1'b0;
    end else begin
      normal_valid <= variance_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [POS_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < VAR_W; bit_index++) begin
      if (variance[bit_index]) begin
        position = POS_W'(bit_index);
      end
    end
    normal_zero <= variance == '0;
    normal_mean <= variance_mean;
    normal_position <= position;
    normal_mantissa <= 4'((variance << (POS_W'(VAR_W - 1) - position)) >> (VAR_W - 5));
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
    product <= normal_mean * recip_table(normal_mantissa);
  end

  // Scale by 2^(11 - position), round and saturate
  logic [SCALED_W-1:0] scaled;

  always_comb begin
    if (product_position <= POS_W'(UNITY)) begin
      scaled = SCALED_W'(product) << (POS_W'(UNITY) - product_position);
    end else begin
      scaled = (SCALED_W'(product) + (SCALED_W'(1) << (product_position - POS_W'(UNITY + 1))))
          >> (product_position - POS_W'(UNITY));
    end
  end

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
      if (product_valid) begin
        llr_scale <= (product_zero || scaled > SCALED_W'(255)) ? 8'd255 : scaled[7:0];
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
    case (step)
      7'd0: return 8'sd127;
      7'd1: return 8'sd127;
      7'd2: return 8'sd127;
      7'd3: return 8'sd127;
      7'd4: return 8'sd126;
      7'd5: return 8'sd126;
      7'd6: return 8'sd126;
      7'd7: return 8'sd125;
      7'd8: return 8'sd125;
      7'd9: return 8'sd124;
      7'd10: return 8'sd123;
      7'd11: return 8'sd122;
      7'd12: return 8'sd122;
      7'd13: return 8'sd121;
      7'd14: return 8'sd120;
      7'd15: return 8'sd118;
      7'd16: return 8'sd117;
      7'd17: return 8'sd116;
      7'd18: return 8'sd115;
      7'd19: return 8'sd113;
      7'd20: return 8'sd112;
      7'd21: return 8'sd111;
      7'd22: return 8'sd109;
      7'd23: return 8'sd107;
      7'd24: return 8'sd106;
      7'd25: return 8'sd104;
      7'd26: return 8'sd102;
      7'd27: return 8'sd100;
      7'd28: return 8'sd98;
      7'd29: return 8'sd96;
      7'd30: return 8'sd94;
      7'd31: return 8'sd92;
      7'd32: return 8'sd90;
      7'd33: return 8'sd88;
      7'd34: return 8'sd85;
      7'd35: return 8'sd83;
      7'd36: return 8'sd81;
      7'd37: return 8'sd78;
      7'd38: return 8'sd76;
      7'd39: return 8'sd73;
      7'd40: return 8'sd71;
      7'd41: return 8'sd68;
      7'd42: return 8'sd65;
      7'd43: return 8'sd63;
      7'd44: return 8'sd60;
      7'd45: return 8'sd57;
      7'd46: return 8'sd54;
      7'd47: return 8'sd51;
      7'd48: return 8'sd49;
      7'd49: return 8'sd46;
      7'd50: return 8'sd43;
      7'd51: return 8'sd40;
      7'd52: return 8'sd37;
      7'd53: return 8'sd34;
      7'd54: return 8'sd31;
      7'd55: return 8'sd28;
      7'd56: return 8'sd25;
      7'd57: return 8'sd22;
      7'd58: return 8'sd19;
      7'd59: return 8'sd16;
      7'd60: return 8'sd12;
      7'd61: return 8'sd9;
      7'd62: return 8'sd6;
      7'd63: return 8'sd3;
      default: return 8'sd0;
    endcase
  endfunction

  // round(1024 / M) for the mantissa M = 16 + index
  function automatic logic [6:0] recip_table(input logic [3:0] index);
    case (index)
      4'd0: return 7'd64;
      4'd1: return 7'd60;
      4'd2: return 7'd57;
      4'd3: return 7'd54;
      4'd4: return 7'd51;
      4'd5: return 7'd49;
      4'd6: return 7'd47;
      4'd7: return 7'd45;
      4'd8: return 7'd43;
      4'd9: return 7'd41;
      4'd10: return 7'd39;
      4'd11: return 7'd38;
      4'd12: return 7'd37;
      4'd13: return 7'd35;
      4'd14: return 7'd34;
      default: return 7'd33;
    endcase
  endfunction

endmodule
