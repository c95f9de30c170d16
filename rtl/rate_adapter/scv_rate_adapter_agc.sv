// Gain control in the log domain. The gain is kept as 32 * log2 of the amplitude gain, which is
// in the same 1/16 steps as a power log, so the output power of a block is its input power
// plus the gain. Each valid block moves the gain an eighth of the way toward the target minus
// the input power, which makes the settling time independent of the signal level.
module scv_rate_adapter_agc
  import scv_pkg::*;
  import scv_rate_adapter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic [7:0] agc_target,
    input scv_rate_e rate,
    input logic agc_run,
    input logic hold,
    input logic cold_start,
    input logic warm_start,
    input logic snapshot,
    input logic promote,
    output logic [GAIN_W-1:0] gain,
    output logic settled
);

  localparam int TARGET_SQUARE_W = 16;
  localparam int DIFF_W = POWER_W + 1;
  localparam int ACC_FRAC = 6;
  localparam int ACC_W = 8 + ACC_FRAC;
  localparam int STEP_SHIFT = 3;
  localparam int STEP_SHIFT_W = 2;
  localparam int ERROR_W = DIFF_W + ACC_FRAC + 1;
  localparam int SETTLE_TOLERANCE = 16;
  localparam int SETTLE_BLOCKS = 8;
  localparam int SETTLE_COUNT_W = $clog2(SETTLE_BLOCKS + 1);
  localparam int LEAD_W = $clog2(TARGET_SQUARE_W);

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam logic signed [ERROR_W-1:0] ERROR_LIMIT = ERROR_W'(SETTLE_TOLERANCE << ACC_FRAC);

  // Target power, same log format as the measured power
  logic [TARGET_SQUARE_W-1:0] target_square;
  logic [POWER_W-1:0] target_power;
  logic [LEAD_W-1:0] target_lead;
  logic [MANTISSA_W-1:0] target_mantissa;

  always_comb begin
    target_lead = '0;
    for (int bit_index = 0; bit_index < TARGET_SQUARE_W; bit_index++) begin
      if (target_square[bit_index]) begin
        target_lead = LEAD_W'(bit_index);
      end
    end
    target_mantissa = MANTISSA_W'({target_square, {MANTISSA_W{1'b0}}} >> target_lead);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_square <= '0;
      target_power  <= '0;
    end else begin
      target_square <= agc_target * agc_target;
      if (target_square == '0) begin
        target_power <= '0;
      end else begin
        target_power <= (POWER_W'(target_lead) << $clog2(LOG_STEPS)) +
            POWER_W'(log_fraction(target_mantissa));
      end
    end
  end

  // Distance of the input power from the target
  logic diff_valid;
  logic signed [DIFF_W-1:0] diff;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid <= 1'b0;
      diff <= '0;
    end else begin
      diff_valid <= power_valid;
      diff <= DIFF_W'(target_power) - DIFF_W'(power);
    end
  end

  // Step per update, larger where blocks arrive every second or fourth cycle
  logic [STEP_SHIFT_W-1:0] step_shift;

  always_comb begin
    case (rate)
      RATE_FULL: step_shift = STEP_SHIFT_W'(STEP_SHIFT);
      RATE_HALF: step_shift = STEP_SHIFT_W'(STEP_SHIFT - 1);
      default:   step_shift = STEP_SHIFT_W'(STEP_SHIFT - 2);
    endcase
  end

  // Gain accumulator
  logic update;
  logic signed [ACC_W-1:0] gain_acc;
  logic signed [ACC_W-1:0] saved_acc;
  logic signed [ERROR_W-1:0] error;
  logic signed [ERROR_W-1:0] acc_next;
  logic within_tolerance;
  logic [SETTLE_COUNT_W-1:0] settle_count;

  assign update = diff_valid && agc_run && !hold;
  assign error = (ERROR_W'(diff) <<< ACC_FRAC) - ERROR_W'(gain_acc);
  assign acc_next = ERROR_W'(gain_acc) + (error >>> step_shift);
  assign within_tolerance = (error <= ERROR_LIMIT) && (error >= -ERROR_LIMIT);

  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      gain_acc <= '0;
    end else if (warm_start) begin
      gain_acc <= saved_acc;
    end else if (update) begin
      if (acc_next > ERROR_W'(ACC_MAX)) begin
        gain_acc <= ACC_MAX;
      end else if (acc_next < ERROR_W'(ACC_MIN)) begin
        gain_acc <= ACC_MIN;
      end else begin
        gain_acc <= ACC_W'(acc_next);
      end
    end
  end

  // Saved gain for a warm start. Only rst_n clears it, a cold start leaves it.
  scv_saved_state #(
      .WIDTH(ACC_W)
  ) u_saved (
      .clk     (clk),
      .rst_n   (rst_n),
      .snapshot(snapshot),
      .promote (promote),
      .live    (gain_acc),
      .saved   (saved_acc)
  );

  // Settled after SETTLE_BLOCKS updates in a row within tolerance
  always_ff @(posedge clk) begin
    if (!rst_n || cold_start || warm_start) begin
      settle_count <= '0;
      settled <= 1'b0;
    end else if (update) begin
      if (!within_tolerance) begin
        settle_count <= '0;
        settled <= 1'b0;
      end else if (settle_count != SETTLE_COUNT_W'(SETTLE_BLOCKS)) begin
        settle_count <= settle_count + 1'b1;
        settled <= settle_count == SETTLE_COUNT_W'(SETTLE_BLOCKS - 1);
      end
    end
  end

  // Linear gain in Q4.12
  logic signed [7:0] gain_log;
  logic signed [2:0] gain_exponent;
  logic [GAIN_W-1:0] gain_linear;

  assign gain_log = 8'(gain_acc >>> ACC_FRAC);
  assign gain_exponent = 3'(gain_log >>> 5);

  always_comb begin
    if (gain_exponent >= 0) begin
      gain_linear = GAIN_W'(gain_mantissa(gain_log[4:0])) << gain_exponent;
    end else begin
      gain_linear = GAIN_W'(gain_mantissa(gain_log[4:0])) >> (-gain_exponent);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain <= GAIN_W'(1 << GAIN_FRAC);
    end else begin
      gain <= gain_linear;
    end
  end

endmodule
