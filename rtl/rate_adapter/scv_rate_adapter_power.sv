// Block power as log2 of the mean square in 1/16 steps. The squares of all four lanes go
// through a pipelined adder tree, a saturated sample counts as full scale, and the log is
// the leading-one position plus a table over the next five bits. A block is flagged as low
// power in the same stage that its power is registered.
module scv_rate_adapter_power
  import scv_pkg::*;
  import scv_rate_adapter_pkg::*;
#(
    parameter int ADC_PAR = 128
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] in_data,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] in_sat,
    input logic [POWER_W-1:0] los_threshold,
    output logic power_valid,
    output logic power_sat,
    output logic [POWER_W-1:0] power,
    output logic low_power
);

  localparam int SAMPLES = ADC_LANES * ADC_PAR;
  localparam int SAMPLES_LOG2 = $clog2(SAMPLES);
  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int TREE_LEVELS = 9;
  localparam int SUM_W = SQUARE_W + TREE_LEVELS;
  localparam int MSB_W = $clog2(SUM_W);
  localparam logic [SQUARE_W-1:0] FULL_SCALE = 1 << (2 * SAMPLE_W - 2);

  // Squares
  logic valid_square_q;
  logic [SAMPLES-1:0][SQUARE_W-1:0] square;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_square_q <= 1'b0;
    end else begin
      valid_square_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        if (in_sat[lane][sample]) begin
          square[lane*ADC_PAR+sample] <= FULL_SCALE;
        end else begin
          square[lane*ADC_PAR+sample] <=
              SQUARE_W'($signed(in_data[lane][sample]) * $signed(in_data[lane][sample]));
        end
      end
    end
  end

  // Sum of squares
  logic sum_valid;
  logic [SUM_W-1:0] block_sum;

  scv_sum_tree #(
      .SIGNED(1'b0),
      .N(SAMPLES),
      .W(SQUARE_W),
      .LEVELS(TREE_LEVELS),
      .LEVELS_PER_STAGE(1)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_square_q),
      .in_data(square),
      .out_valid(sum_valid),
      .out_sum(block_sum)
  );

  // Saturation anywhere in the block, kept in step with the sum
  localparam int SAT_DELAY = TREE_LEVELS + 1;

  logic sat_square_q;
  logic [SAT_DELAY-1:0] sat_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_square_q <= 1'b0;
      sat_pipe <= '0;
    end else begin
      sat_square_q <= in_valid && (|in_sat);
      sat_pipe <= {sat_pipe[SAT_DELAY-2:0], sat_square_q};
    end
  end

  // Leading one and mantissa
  logic valid_lead_q;
  logic [MSB_W-1:0] lead;
  logic [MANTISSA_W-1:0] mantissa;
  logic nonzero;
  logic [MSB_W-1:0] lead_q;
  logic [MANTISSA_W-1:0] mantissa_q;
  logic nonzero_q;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (block_sum[bit_index]) begin
        lead = MSB_W'(bit_index);
      end
    end
    nonzero  = block_sum != '0;
    mantissa = MANTISSA_W'({block_sum, {MANTISSA_W{1'b0}}} >> lead);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_lead_q <= 1'b0;
    end else begin
      valid_lead_q <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    lead_q <= lead;
    mantissa_q <= mantissa;
    nonzero_q <= nonzero;
  end

  // Power and low-power flag. A mean square below 1 reads as zero power.
  logic [POWER_W-1:0] power_next;

  always_comb begin
    if (!nonzero_q || lead_q < MSB_W'(SAMPLES_LOG2)) begin
      power_next = '0;
    end else begin
      power_next = (POWER_W'(lead_q - MSB_W'(SAMPLES_LOG2)) << $clog2(LOG_STEPS)) +
          POWER_W'(log_fraction(mantissa_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
      power_sat <= 1'b0;
      power <= '0;
      low_power <= 1'b0;
    end else begin
      power_valid <= valid_lead_q;
      power_sat   <= valid_lead_q && sat_pipe[SAT_DELAY-1];
      low_power   <= valid_lead_q && (power_next < los_threshold);
      if (valid_lead_q) begin
        power <= power_next;
      end
    end
  end

endmodule
