// Derotates each lane by its NCO phase, sharing one phasor between the polarizations. Lane k of a
// block takes the base phase plus k times the per-symbol frequency, and the base advances by LANES
// times the frequency per valid block. Both products come from registers loaded a cycle ahead, so the
// base recursion is a single add. The complex product uses three real multipliers.
module scv_freq_derotator
  import scv_pkg::*;
  import scv_freq_pkg::*;
  import scv_freq_table_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data,
    input scv_flags_t [POLS-1:0][LANES-1:0] in_flags,
    input logic [NCO_W-1:0] nco_freq,

    output logic [LANES-1:0][NCO_W-1:0] lane_phase,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] out_data,
    output scv_flags_t [POLS-1:0][LANES-1:0] out_flags,
    output logic [LANES-1:0][PHASE_W-1:0] out_phase
);

  localparam int LAST = DEROTATOR_LAT - 1;
  localparam logic signed [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [PRODUCT_W-COEF_FRAC-1:0] SYM_MAX = (1 <<< (SYM_W - 1)) - 1;
  localparam logic signed [PRODUCT_W-COEF_FRAC-1:0] SYM_MIN = -(1 <<< (SYM_W - 1));

  // Control pipeline, indexed by stage (the input register is stage 1)
  logic [LAST:2] valid;
  logic [LAST:2][TAG_W-1:0] tag;
  scv_flags_t [LAST:2][POLS-1:0][LANES-1:0] flags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LAST-1:2], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag   <= {tag[LAST-1:2], in_tag};
    flags <= {flags[LAST-1:2], in_flags};
  end

  // NCO
  logic [NCO_W-1:0] base_phase;
  logic [NCO_W-1:0] block_step;
  logic [LANES-1:0][NCO_W-1:0] lane_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_phase  <= '0;
      block_step  <= '0;
      lane_offset <= '0;
    end else begin
      block_step <= NCO_W'(LANES * nco_freq);
      for (int k = 0; k < LANES; k++) begin
        lane_offset[k] <= NCO_W'(k * nco_freq);
      end
      if (in_valid) begin
        base_phase <= base_phase + block_step;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      lane_phase[k] <= base_phase + lane_offset[k];
    end
  end

  // Quarter-turn table
  logic [LANES-1:0][2*COEF_FRAC-1:0] rotator_entry;
  logic [LANES-1:0][1:0] quadrant;
  logic [LAST:3][LANES-1:0][PHASE_W-1:0] phase_delay;

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      rotator_entry[k] <= ROTATOR_TABLE[lane_phase[k][NCO_W-3-:QUARTER_W]];
      quadrant[k] <= lane_phase[k][NCO_W-1-:2];
    end
    phase_delay[3] <= lane_phase_top(lane_phase);
    for (int stage = 4; stage <= LAST; stage++) begin
      phase_delay[stage] <= phase_delay[stage-1];
    end
  end

  function automatic logic [LANES-1:0][PHASE_W-1:0] lane_phase_top(
      input logic [LANES-1:0][NCO_W-1:0] phase);
    for (int k = 0; k < LANES; k++) begin
      lane_phase_top[k] = phase[k][NCO_W-1-:PHASE_W];
    end
  endfunction

  // Derotating phasor, cos - j sin of the lane phase
  logic signed [COEF_W-1:0] phasor_re[LANES];
  logic signed [COEF_W-1:0] phasor_im[LANES];

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [COEF_W-1:0] table_cos;
      logic signed [COEF_W-1:0] table_sin;
      table_cos = COEF_W'(rotator_entry[k][2*COEF_FRAC-1-:COEF_FRAC]);
      table_sin = COEF_W'(rotator_entry[k][COEF_FRAC-1:0]);
      case (quadrant[k])
        2'd0: begin
          phasor_re[k] <= table_cos;
          phasor_im[k] <= -table_sin;
        end
        2'd1: begin
          phasor_re[k] <= -table_sin;
          phasor_im[k] <= -table_cos;
        end
        2'd2: begin
          phasor_re[k] <= -table_cos;
          phasor_im[k] <= table_sin;
        end
        default: begin
          phasor_re[k] <= table_sin;
          phasor_im[k] <= table_cos;
        end
      endcase
    end
  end

  // Data delay and operand sums
  logic signed [SYM_W-1:0] data_re[2:5][POLS][LANES];
  logic signed [SYM_W-1:0] data_im[2:5][POLS][LANES];
  logic signed [SYM_W:0] data_sum[POLS][LANES];
  logic signed [COEF_W-1:0] coef_plain[LANES];
  logic signed [COEF_SUM_W-1:0] coef_difference[LANES];
  logic signed [COEF_SUM_W-1:0] coef_sum[LANES];

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        data_re[2][p][k] <= in_data[p][k][RE];
        data_im[2][p][k] <= in_data[p][k][IM];
        data_sum[p][k]   <= (SYM_W + 1)'(data_re[4][p][k]) + (SYM_W + 1)'(data_im[4][p][k]);
      end
    end
    for (int stage = 3; stage <= 5; stage++) begin
      data_re[stage] <= data_re[stage-1];
      data_im[stage] <= data_im[stage-1];
    end
    for (int k = 0; k < LANES; k++) begin
      coef_plain[k] <= phasor_re[k];
      coef_difference[k] <= COEF_SUM_W'(phasor_im[k]) - COEF_SUM_W'(phasor_re[k]);
      coef_sum[k] <= COEF_SUM_W'(phasor_re[k]) + COEF_SUM_W'(phasor_im[k]);
    end
  end

  // Three-multiplier complex product
  logic signed [PRODUCT_W-1:0] product_common[POLS][LANES];
  logic signed [PRODUCT_W-1:0] product_re[POLS][LANES];
  logic signed [PRODUCT_W-1:0] product_im[POLS][LANES];

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        product_common[p][k] <= PRODUCT_W'(coef_plain[k]) * PRODUCT_W'(data_sum[p][k]);
        product_im[p][k] <= PRODUCT_W'(data_re[5][p][k]) * PRODUCT_W'(coef_difference[k]);
        product_re[p][k] <= PRODUCT_W'(data_im[5][p][k]) * PRODUCT_W'(coef_sum[k]);
      end
    end
  end

  logic signed [PRODUCT_W-1:0] rotated_re[POLS][LANES];
  logic signed [PRODUCT_W-1:0] rotated_im[POLS][LANES];

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        rotated_re[p][k] <= product_common[p][k] - product_re[p][k] + ROUND;
        rotated_im[p][k] <= product_common[p][k] + product_im[p][k] + ROUND;
      end
    end
  end

  // Scale and saturate
  function automatic logic [SYM_W-1:0] scale_symbol(input logic signed [PRODUCT_W-1:0] value);
    logic signed [PRODUCT_W-COEF_FRAC-1:0] scaled;
    scaled = (PRODUCT_W - COEF_FRAC)'(value >>> COEF_FRAC);
    if (scaled > SYM_MAX) begin
      return SYM_MAX[SYM_W-1:0];
    end else if (scaled < SYM_MIN) begin
      return SYM_MIN[SYM_W-1:0];
    end
    return scaled[SYM_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid[LAST];
    end
  end

  always_ff @(posedge clk) begin
    out_tag   <= tag[LAST];
    out_flags <= flags[LAST];
    out_phase <= phase_delay[LAST];
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        out_data[p][k][RE] <= scale_symbol(rotated_re[p][k]);
        out_data[p][k][IM] <= scale_symbol(rotated_im[p][k]);
      end
    end
  end

endmodule
