// Log-domain power format and gain tables of the rate adapter
package scv_rate_adapter_pkg;

  localparam int MANTISSA_W = 5;
  localparam int LOG_STEPS = 16;
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC = 12;
  localparam int GAIN_MANTISSA_W = 13;

  // round(16 * log2(1 + (k + 0.5) / 32)), the fraction of a power log from the mantissa bits
  function automatic logic [4:0] log_fraction(input logic [MANTISSA_W-1:0] mantissa);
    case (mantissa)
      5'd0: return 5'd0;
      5'd1: return 5'd1;
      5'd2, 5'd3: return 5'd2;
      5'd4: return 5'd3;
      5'd5, 5'd6: return 5'd4;
      5'd7, 5'd8: return 5'd5;
      5'd9: return 5'd6;
      5'd10, 5'd11: return 5'd7;
      5'd12, 5'd13: return 5'd8;
      5'd14, 5'd15: return 5'd9;
      5'd16, 5'd17: return 5'd10;
      5'd18, 5'd19, 5'd20: return 5'd11;
      5'd21, 5'd22: return 5'd12;
      5'd23, 5'd24: return 5'd13;
      5'd25, 5'd26, 5'd27: return 5'd14;
      5'd28, 5'd29, 5'd30: return 5'd15;
      default: return 5'd16;
    endcase
  endfunction

  // round(4096 * 2**(k / 32)), the gain mantissa in Q1.12
  function automatic logic [GAIN_MANTISSA_W-1:0] gain_mantissa(input logic [4:0] fraction);
    case (fraction)
      5'd0: return 13'd4096;
      5'd1: return 13'd4186;
      5'd2: return 13'd4277;
      5'd3: return 13'd4371;
      5'd4: return 13'd4467;
      5'd5: return 13'd4565;
      5'd6: return 13'd4664;
      5'd7: return 13'd4767;
      5'd8: return 13'd4871;
      5'd9: return 13'd4978;
      5'd10: return 13'd5087;
      5'd11: return 13'd5198;
      5'd12: return 13'd5312;
      5'd13: return 13'd5428;
      5'd14: return 13'd5547;
      5'd15: return 13'd5668;
      5'd16: return 13'd5793;
      5'd17: return 13'd5919;
      5'd18: return 13'd6049;
      5'd19: return 13'd6182;
      5'd20: return 13'd6317;
      5'd21: return 13'd6455;
      5'd22: return 13'd6597;
      5'd23: return 13'd6741;
      5'd24: return 13'd6889;
      5'd25: return 13'd7039;
      5'd26: return 13'd7194;
      5'd27: return 13'd7351;
      5'd28: return 13'd7512;
      5'd29: return 13'd7677;
      5'd30: return 13'd7845;
      default: return 13'd8016;
    endcase
  endfunction

endpackage
