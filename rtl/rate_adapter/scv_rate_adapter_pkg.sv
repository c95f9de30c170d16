// Log-domain power format and gain tables of the rate adapter
package scv_rate_adapter_pkg;

  localparam int MANTISSA_W = 5;
  localparam int LOG_STEPS = 16;
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC = 12;
  localparam int GAIN_MANTISSA_W = 13;
  // Samples that share one copy of the linear gain
  localparam int GAIN_GROUP = 8;

  // round(16 * log2(1 + (k + 0.5) / 32)), the fraction of a power log from the mantissa bits
  localparam logic [4:0] LOG_FRACTION[32] = '{
      5'd0,
      5'd1,
      5'd2,
      5'd2,
      5'd3,
      5'd4,
      5'd4,
      5'd5,
      5'd5,
      5'd6,
      5'd7,
      5'd7,
      5'd8,
      5'd8,
      5'd9,
      5'd9,
      5'd10,
      5'd10,
      5'd11,
      5'd11,
      5'd11,
      5'd12,
      5'd12,
      5'd13,
      5'd13,
      5'd14,
      5'd14,
      5'd14,
      5'd15,
      5'd15,
      5'd15,
      5'd16
  };

  // round(4096 * 2**(k / 32)), the gain mantissa in Q1.12
  localparam logic [GAIN_MANTISSA_W-1:0] GAIN_MANTISSA[32] = '{
      13'd4096,
      13'd4186,
      13'd4277,
      13'd4371,
      13'd4467,
      13'd4565,
      13'd4664,
      13'd4767,
      13'd4871,
      13'd4978,
      13'd5087,
      13'd5198,
      13'd5312,
      13'd5428,
      13'd5547,
      13'd5668,
      13'd5793,
      13'd5919,
      13'd6049,
      13'd6182,
      13'd6317,
      13'd6455,
      13'd6597,
      13'd6741,
      13'd6889,
      13'd7039,
      13'd7194,
      13'd7351,
      13'd7512,
      13'd7677,
      13'd7845,
      13'd8016
  };

  function automatic logic [4:0] log_fraction(input logic [MANTISSA_W-1:0] mantissa);
    return LOG_FRACTION[mantissa];
  endfunction

  function automatic logic [GAIN_MANTISSA_W-1:0] gain_mantissa(input logic [4:0] fraction);
    return GAIN_MANTISSA[fraction];
  endfunction

endpackage
