// Coarse frequency estimate from the lag-one products of the equalized symbols in the fourth-power
// domain (square for BPSK). Each increment of the power-domain angle becomes a unit phasor from a
// table, the phasors of a fixed set of lanes are summed over a window of valid blocks, and the angle
// of the sum gives the offset without a multiplier.
module scv_freq_coarse
  import scv_pkg::*;
  import scv_freq_pkg::*;
  import scv_freq_table_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,

    input logic angle_valid,
    input logic [POLS-1:0][LANES-1:0][POWER_ANGLE_W-1:0] power_angle,
    input logic [POLS-1:0][LANES-1:0] angle_excluded,
    input scv_mod_e modulation,
    input logic hold,
    input logic cold_start,

    output logic [FREQ_W-1:0] coarse_freq
);

  localparam int TERMS = POLS * COARSE_LANES;
  localparam int PART_W = COARSE_PHASOR_W + 2;
  localparam int BLOCK_SUM_W = COARSE_PHASOR_W + 4;
  localparam int INDEX_W = 6;

  // Phasor of each increment
  logic phasor_valid;
  logic signed [COARSE_PHASOR_W-1:0] phasor_cos[TERMS];
  logic signed [COARSE_PHASOR_W-1:0] phasor_sin[TERMS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phasor_valid <= 1'b0;
    end else begin
      phasor_valid <= angle_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 1; k <= COARSE_LANES; k++) begin
        logic [POWER_ANGLE_W-1:0] difference;
        logic [ANGLE_W-1:0] increment;
        // The two bits below the table index are only the rounding remainder.
        // verilator lint_off UNUSEDSIGNAL
        logic [ANGLE_W-1:0] rounded;
        // verilator lint_on UNUSEDSIGNAL
        logic [INDEX_W-1:0] index;
        logic [2*COARSE_PHASOR_W-1:0] entry;
        difference = power_angle[p][k] - power_angle[p][k-1];
        if (modulation == MOD_BPSK) begin
          increment = difference[POWER_ANGLE_W-1:1];
        end else begin
          increment = difference[ANGLE_W-1:0];
        end
        rounded = increment + ANGLE_W'(2);
        index   = rounded[ANGLE_W-1-:INDEX_W];
        entry   = COARSE_PHASOR_TABLE[index];
        if (angle_excluded[p][k] || angle_excluded[p][k-1]) begin
          phasor_cos[p*COARSE_LANES+k-1] <= '0;
          phasor_sin[p*COARSE_LANES+k-1] <= '0;
        end else begin
          phasor_cos[p*COARSE_LANES+k-1] <= entry[2*COARSE_PHASOR_W-1-:COARSE_PHASOR_W];
          phasor_sin[p*COARSE_LANES+k-1] <= entry[COARSE_PHASOR_W-1:0];
        end
      end
    end
  end

  // Block sum, two levels per stage
  logic part_valid;
  logic block_valid;
  logic signed [PART_W-1:0] part_cos[TERMS/4];
  logic signed [PART_W-1:0] part_sin[TERMS/4];
  logic signed [BLOCK_SUM_W-1:0] block_cos;
  logic signed [BLOCK_SUM_W-1:0] block_sin;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid  <= 1'b0;
      block_valid <= 1'b0;
    end else begin
      part_valid  <= phasor_valid;
      block_valid <= part_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < TERMS / 4; j++) begin
      part_cos[j] <= (PART_W'(phasor_cos[4*j]) + PART_W'(phasor_cos[4*j+1]))
                   + (PART_W'(phasor_cos[4*j+2]) + PART_W'(phasor_cos[4*j+3]));
      part_sin[j] <= (PART_W'(phasor_sin[4*j]) + PART_W'(phasor_sin[4*j+1]))
                   + (PART_W'(phasor_sin[4*j+2]) + PART_W'(phasor_sin[4*j+3]));
    end
    block_cos <= (BLOCK_SUM_W'(part_cos[0]) + BLOCK_SUM_W'(part_cos[1]))
               + (BLOCK_SUM_W'(part_cos[2]) + BLOCK_SUM_W'(part_cos[3]));
    block_sin <= (BLOCK_SUM_W'(part_sin[0]) + BLOCK_SUM_W'(part_sin[1]))
               + (BLOCK_SUM_W'(part_sin[2]) + BLOCK_SUM_W'(part_sin[3]));
  end

  // Window accumulator
  logic [COARSE_BLOCKS_W-1:0] window_count;
  logic signed [COARSE_ACC_W-1:0] sum_cos;
  logic signed [COARSE_ACC_W-1:0] sum_sin;
  logic window_done;
  logic signed [COARSE_ACC_W-1:0] window_cos;
  logic signed [COARSE_ACC_W-1:0] window_sin;

  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      window_count <= '0;
      sum_cos <= '0;
      sum_sin <= '0;
      window_done <= 1'b0;
    end else begin
      window_done <= 1'b0;
      if (block_valid && !hold) begin
        window_count <= window_count + 1'b1;
        if (window_count == '1) begin
          sum_cos <= '0;
          sum_sin <= '0;
          window_done <= 1'b1;
        end else begin
          sum_cos <= sum_cos + COARSE_ACC_W'(block_cos);
          sum_sin <= sum_sin + COARSE_ACC_W'(block_sin);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid && !hold && window_count == '1) begin
      window_cos <= sum_cos + COARSE_ACC_W'(block_cos);
      window_sin <= sum_sin + COARSE_ACC_W'(block_sin);
    end
  end

  // Angle of the window sum
  logic fold_done;
  logic [1:0] fold_quadrant;
  logic [COARSE_ACC_W-1:0] fold_m;
  logic [COARSE_ACC_W-1:0] fold_n;
  logic angle_done;
  logic [1:0] angle_quadrant;
  logic [ANGLE_W-1:0] angle_theta;

  function automatic logic [COARSE_MANTISSA_W-1:0] mantissa(input logic [COARSE_ACC_W-1:0] value,
                                                            input logic [COARSE_ACC_W-1:0] both);
    for (int bit_index = COARSE_ACC_W - 1; bit_index >= COARSE_MANTISSA_W; bit_index--) begin
      if (both[bit_index]) begin
        return COARSE_MANTISSA_W'(value >> (bit_index - COARSE_MANTISSA_W + 1));
      end
    end
    return value[COARSE_MANTISSA_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      fold_done  <= 1'b0;
      angle_done <= 1'b0;
    end else begin
      fold_done  <= window_done;
      angle_done <= fold_done;
    end
  end

  always_ff @(posedge clk) begin
    if (window_cos > 0 && window_sin >= 0) begin
      fold_quadrant <= 2'd0;
      fold_m <= window_cos;
      fold_n <= window_sin;
    end else if (window_cos <= 0 && window_sin > 0) begin
      fold_quadrant <= 2'd1;
      fold_m <= window_sin;
      fold_n <= -window_cos;
    end else if (window_cos < 0 && window_sin <= 0) begin
      fold_quadrant <= 2'd2;
      fold_m <= -window_cos;
      fold_n <= -window_sin;
    end else begin
      fold_quadrant <= 2'd3;
      fold_m <= -window_sin;
      fold_n <= window_cos;
    end
  end

  always_ff @(posedge clk) begin
    logic [COARSE_ACC_W-1:0] both;
    both = fold_m | fold_n;
    angle_quadrant <= fold_quadrant;
    angle_theta <= COARSE_ATAN_TABLE[{mantissa(fold_m, both), mantissa(fold_n, both)}];
  end

  // Offset per symbol, a quarter (half for BPSK) of the power-domain angle
  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      coarse_freq <= '0;
    end else if (angle_done) begin
      if (modulation == MOD_BPSK) begin
        coarse_freq <= {
          {(FREQ_W - ANGLE_W - 15) {angle_quadrant[1]}}, angle_quadrant, angle_theta, 13'b0
        };
      end else begin
        coarse_freq <= {
          {(FREQ_W - ANGLE_W - 14) {angle_quadrant[1]}}, angle_quadrant, angle_theta, 12'b0
        };
      end
    end
  end

endmodule
