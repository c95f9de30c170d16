// Fine frequency detector. Each symbol angle comes from a quadrant fold and a table over 4-bit
// mantissas, is raised to the fourth power (square for BPSK) and has four (two) times its lane's NCO
// phase taken off, which gives the angle of the derotated symbol. The shortest-path increments of
// consecutive angles across both polarizations are summed and scaled by the reciprocal of their count.
module scv_freq_detector
  import scv_pkg::*;
  import scv_freq_pkg::*;
  import scv_freq_table_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data,
    input scv_flags_t [POLS-1:0][LANES-1:0] in_flags,
    input logic [LANES-1:0][NCO_W-1:0] lane_phase,
    input scv_mod_e modulation,

    output logic error_valid,
    output logic signed [ERROR_W-1:0] error,
    output logic angle_valid,
    output logic [POLS-1:0][LANES-1:0][POWER_ANGLE_W-1:0] power_angle,
    output logic [POLS-1:0][LANES-1:0] angle_excluded
);

  localparam int TERMS = POLS * LANES;


  function automatic int tree_width(input int stage);
    int width = TERMS;
    for (int level = 0; level < stage; level++) begin
      width = (width + TREE_RADIX - 1) / TREE_RADIX;
    end
    return width;
  endfunction

  // Quadrant fold
  logic fold_valid;
  logic [POLS-1:0][LANES-1:0][1:0] fold_quadrant;
  logic [POLS-1:0][LANES-1:0][MAG_W-1:0] fold_m;
  logic [POLS-1:0][LANES-1:0][MAG_W-1:0] fold_n;
  logic [POLS-1:0][LANES-1:0] fold_excluded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        logic signed [SYM_W-1:0] re;
        logic signed [SYM_W-1:0] im;
        logic [MAG_W-1:0] re_neg;
        logic [MAG_W-1:0] im_neg;
        re = in_data[p][k][RE];
        im = in_data[p][k][IM];
        re_neg = MAG_W'(-re);
        im_neg = MAG_W'(-im);
        if (re > 0 && im >= 0) begin
          fold_quadrant[p][k] <= 2'd0;
          fold_m[p][k] <= MAG_W'(re);
          fold_n[p][k] <= MAG_W'(im);
        end else if (re <= 0 && im > 0) begin
          fold_quadrant[p][k] <= 2'd1;
          fold_m[p][k] <= MAG_W'(im);
          fold_n[p][k] <= re_neg;
        end else if (re < 0 && im <= 0) begin
          fold_quadrant[p][k] <= 2'd2;
          fold_m[p][k] <= re_neg;
          fold_n[p][k] <= im_neg;
        end else begin
          fold_quadrant[p][k] <= 2'd3;
          fold_m[p][k] <= im_neg;
          fold_n[p][k] <= MAG_W'(re);
        end
        fold_excluded[p][k] <= in_flags[p][k].sat | in_flags[p][k].low_power;
      end
    end
  end

  // Mantissa normalization and angle table
  function automatic logic [MANTISSA_W-1:0] mantissa(input logic [MAG_W-1:0] value,
                                                     input logic [MAG_W-1:0] both);
    for (int bit_index = MAG_W - 1; bit_index >= MANTISSA_W; bit_index--) begin
      if (both[bit_index]) begin
        return MANTISSA_W'(value >> (bit_index - MANTISSA_W + 1));
      end
    end
    return value[MANTISSA_W-1:0];
  endfunction

  logic [POLS-1:0][LANES-1:0][ANGLE_W-1:0] theta;
  logic [POLS-1:0][LANES-1:0] odd_quadrant;
  logic [LANES-1:0][DEROTATED_W-1:0] phase_low;
  logic [LANES-1:0][DEROTATED_W-1:0] phase_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle_valid <= 1'b0;
    end else begin
      angle_valid <= fold_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        logic [MAG_W-1:0] both;
        both = fold_m[p][k] | fold_n[p][k];
        theta[p][k] <= FINE_ATAN_TABLE[{
          mantissa(fold_m[p][k], both), mantissa(fold_n[p][k], both)
        }];
        odd_quadrant[p][k] <= fold_quadrant[p][k][0];
      end
    end
    angle_excluded <= fold_excluded;
    for (int k = 0; k < LANES; k++) begin
      phase_low[k]  <= {lane_phase[k][NCO_W-3-:DEROTATED_W-1], 1'b0};
      phase_high[k] <= lane_phase[k][NCO_W-2-:DEROTATED_W];
    end
  end

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        power_angle[p][k] = {odd_quadrant[p][k], theta[p][k]};
      end
    end
  end

  // Derotated angles and their increments
  logic [POLS-1:0][LANES-1:0][DEROTATED_W-1:0] derotated;
  logic [POLS-1:0][DEROTATED_W-1:0] last_derotated;
  logic [POLS-1:0] last_usable;
  logic increment_valid;
  logic signed [ZETA_W-1:0] zeta[TERMS];
  logic increment_used[TERMS];

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        if (modulation == MOD_BPSK) begin
          derotated[p][k] = {power_angle[p][k], 4'b0} - phase_high[k];
        end else begin
          derotated[p][k] = {theta[p][k], 5'b0} - phase_low[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment_valid <= 1'b0;
      last_usable <= '0;
    end else begin
      increment_valid <= angle_valid;
      if (angle_valid) begin
        for (int p = 0; p < POLS; p++) begin
          last_usable[p] <= !angle_excluded[p][LANES-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      if (angle_valid) begin
        last_derotated[p] <= derotated[p][LANES-1];
      end
      for (int k = 0; k < LANES; k++) begin
        logic [DEROTATED_W-1:0] previous;
        logic previous_usable;
        logic signed [ZETA_W-1:0] increment;
        logic used;
        previous = (k == 0) ? last_derotated[p] : derotated[p][(k+LANES-1)%LANES];
        previous_usable = (k == 0) ? last_usable[p] : !angle_excluded[p][(k+LANES-1)%LANES];
        increment = derotated[p][k] - previous;
        if (modulation != MOD_BPSK) begin
          increment = increment >>> 1;
        end
        used = angle_valid && previous_usable && !angle_excluded[p][k];
        zeta[p*LANES+k] <= used ? increment : '0;
        increment_used[p*LANES+k] <= used;
      end
    end
  end

  // Adder tree, two levels per stage
  logic [TREE_STAGES-1:0] tree_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tree_valid <= '0;
    end else begin
      tree_valid <= {tree_valid[TREE_STAGES-2:0], increment_valid};
    end
  end

  // Levels 1 to TREE_STAGES sit one after another in the node arrays.
  function automatic int level_offset(input int stage);
    int offset = 0;
    for (int level = 1; level < stage; level++) begin
      offset += tree_width(level);
    end
    return offset;
  endfunction

  localparam int NODES = level_offset(TREE_STAGES + 1);
  localparam int ROOT = level_offset(TREE_STAGES);

  logic signed [SUM_W-1:0] node_sum[NODES];
  logic [USE_COUNT_W-1:0] node_count[NODES];

  function automatic logic signed [SUM_W-1:0] term(input int stage, input int index);
    if (index >= tree_width(stage)) begin
      return '0;
    end else if (stage == 0) begin
      return SUM_W'(zeta[index]);
    end
    return node_sum[level_offset(stage)+index];
  endfunction

  function automatic logic [USE_COUNT_W-1:0] term_count(input int stage, input int index);
    if (index >= tree_width(stage)) begin
      return '0;
    end else if (stage == 0) begin
      return USE_COUNT_W'(increment_used[index]);
    end
    return node_count[level_offset(stage)+index];
  endfunction

  always_ff @(posedge clk) begin
    for (int stage = 1; stage <= TREE_STAGES; stage++) begin
      for (int j = 0; j < TERMS; j++) begin
        if (j < tree_width(stage)) begin
          node_sum[level_offset(
              stage
          )+j] <= (term(
              stage - 1, 4 * j
          ) + term(
              stage - 1, 4 * j + 1
          )) + (term(
              stage - 1, 4 * j + 2
          ) + term(
              stage - 1, 4 * j + 3
          ));
          node_count[level_offset(
              stage
          )+j] <= (term_count(
              stage - 1, 4 * j
          ) + term_count(
              stage - 1, 4 * j + 1
          )) + (term_count(
              stage - 1, 4 * j + 2
          ) + term_count(
              stage - 1, 4 * j + 3
          ));
        end
      end
    end
  end

  // Mean by reciprocal
  logic recip_valid;
  logic signed [SUM_W-1:0] total;
  logic [RECIP_W-1:0] recip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recip_valid <= 1'b0;
      error_valid <= 1'b0;
    end else begin
      recip_valid <= tree_valid[TREE_STAGES-1] && node_count[ROOT] != '0;
      error_valid <= recip_valid;
    end
  end

  always_ff @(posedge clk) begin
    total <= node_sum[ROOT];
    recip <= RECIP_TABLE[node_count[ROOT]];
    error <= ERROR_W'((SUM_W + RECIP_W + 1)'(total) * (SUM_W + RECIP_W + 1)'({1'b0, recip}));
  end

endmodule
