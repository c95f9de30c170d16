// SNR per component in 1/16 dB from the mean folded amplitude and the noise variance of one
// polarization. Both are taken to log2 with six fraction bits by a leading-one search and a table,
// so the ratio becomes a difference and a constant multiply.
module scv_monitor_snr (
    input logic clk,
    input logic rst_n,

    input logic [15:0] amplitude,
    input logic [15:0] noise_var,
    output logic signed [15:0] snr
);

  localparam int LOG_W = 10;
  localparam int DIFF_W = 12;
  localparam int PRODUCT_W = 30;
  // 2 log2(64), the six fraction bits of the amplitude, in log2 steps of 1/64
  localparam int AMPLITUDE_OFFSET = 768;
  // 160 log10(2) / 64 in steps of 2^-16
  localparam int DB_SCALE = 49321;
  localparam logic signed [15:0] SNR_MAX = 16'sh7FFF;

  // round(64 log2(1 + k/64))
  localparam logic [5:0] LOG_TABLE[64] = '{
      6'd0,
      6'd1,
      6'd3,
      6'd4,
      6'd6,
      6'd7,
      6'd8,
      6'd10,
      6'd11,
      6'd12,
      6'd13,
      6'd15,
      6'd16,
      6'd17,
      6'd18,
      6'd19,
      6'd21,
      6'd22,
      6'd23,
      6'd24,
      6'd25,
      6'd26,
      6'd27,
      6'd28,
      6'd29,
      6'd30,
      6'd31,
      6'd32,
      6'd34,
      6'd35,
      6'd35,
      6'd36,
      6'd37,
      6'd38,
      6'd39,
      6'd40,
      6'd41,
      6'd42,
      6'd43,
      6'd44,
      6'd45,
      6'd46,
      6'd47,
      6'd47,
      6'd48,
      6'd49,
      6'd50,
      6'd51,
      6'd52,
      6'd52,
      6'd53,
      6'd54,
      6'd55,
      6'd56,
      6'd56,
      6'd57,
      6'd58,
      6'd59,
      6'd60,
      6'd60,
      6'd61,
      6'd62,
      6'd63,
      6'd63
  };

  // Stage 1: leading one and six bits below it
  logic normal_amplitude_zero;
  logic normal_variance_zero;
  logic [3:0] normal_amplitude_position;
  logic [3:0] normal_variance_position;
  logic [5:0] normal_amplitude_mantissa;
  logic [5:0] normal_variance_mantissa;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      normal_amplitude_zero <= 1'b1;
      normal_variance_zero <= 1'b1;
      normal_amplitude_position <= '0;
      normal_variance_position <= '0;
      normal_amplitude_mantissa <= '0;
      normal_variance_mantissa <= '0;
    end else begin
      normal_amplitude_zero <= amplitude == '0;
      normal_variance_zero <= noise_var == '0;
      normal_amplitude_position <= leading_one(amplitude);
      normal_variance_position <= leading_one(noise_var);
      normal_amplitude_mantissa <= mantissa(amplitude, leading_one(amplitude));
      normal_variance_mantissa <= mantissa(noise_var, leading_one(noise_var));
    end
  end

  // Stage 2: log2 values
  logic log_amplitude_zero;
  logic log_variance_zero;
  logic [LOG_W-1:0] log_amplitude;
  logic [LOG_W-1:0] log_variance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_amplitude_zero <= 1'b1;
      log_variance_zero <= 1'b1;
      log_amplitude <= '0;
      log_variance <= '0;
    end else begin
      log_amplitude_zero <= normal_amplitude_zero;
      log_variance_zero <= normal_variance_zero;
      log_amplitude <= {normal_amplitude_position, LOG_TABLE[normal_amplitude_mantissa]};
      log_variance <= {normal_variance_position, LOG_TABLE[normal_variance_mantissa]};
    end
  end

  // Stage 3: log2 of the ratio
  logic diff_amplitude_zero;
  logic diff_variance_zero;
  logic signed [DIFF_W-1:0] diff;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_amplitude_zero <= 1'b1;
      diff_variance_zero <= 1'b1;
      diff <= '0;
    end else begin
      diff_amplitude_zero <= log_amplitude_zero;
      diff_variance_zero <= log_variance_zero;
      diff <= $signed(
          {1'b0, log_amplitude, 1'b0}
      ) - $signed(
          {2'b00, log_variance}
      ) - DIFF_W'(AMPLITUDE_OFFSET);
    end
  end

  // Stage 4: to decibels
  logic product_amplitude_zero;
  logic product_variance_zero;
  logic signed [PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_amplitude_zero <= 1'b1;
      product_variance_zero <= 1'b1;
      product <= '0;
    end else begin
      product_amplitude_zero <= diff_amplitude_zero;
      product_variance_zero <= diff_variance_zero;
      product <= PRODUCT_W'(diff) * $signed(PRODUCT_W'(DB_SCALE));
    end
  end

  // Stage 5: round; no amplitude reads zero and no noise reads the largest value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snr <= '0;
    end else if (product_amplitude_zero) begin
      snr <= '0;
    end else if (product_variance_zero) begin
      snr <= SNR_MAX;
    end else begin
      snr <= 16'((product + PRODUCT_W'(32768)) >>> 16);
    end
  end

  function automatic logic [3:0] leading_one(input logic [15:0] value);
    logic [3:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      if (value[bit_index]) begin
        position = 4'(bit_index);
      end
    end
    return position;
  endfunction

  function automatic logic [5:0] mantissa(input logic [15:0] value, input logic [3:0] position);
    return 6'((value << (4'd15 - position)) >> 9);
  endfunction

endmodule
