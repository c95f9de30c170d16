// Rounds the window estimates of both polarizations, forms jump numbers against the previous
// symbol and sums them into reference quadrant numbers. The sum runs as a parallel prefix within
// the block, on top of a carry that holds the last reference number of the previous valid block.
// Step flags compare only estimates that were not held.
module scv_cpe_unwrap
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    localparam int ESTIMATE_W = 13,
    localparam int FRACTION_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input scv_mod_e in_modulation,
    input logic [3:0] in_window,
    input logic [POLS-1:0][LANES-1:0][ESTIMATE_W-1:0] estimate,
    input logic [POLS-1:0][LANES-1:0] estimate_valid,
    input logic [POLS-1:0][LANES-1:0] estimate_clean,
    output logic [POLS-1:0][LANES-1:0][FRACTION_W-1:0] fraction,
    output logic [POLS-1:0][LANES-1:0][1:0] reference,
    output logic [POLS-1:0][LANES-1:0] doubt
);

  localparam int STAGES = 3;
  localparam int STEPS = $clog2(LANES);
  localparam logic signed [FRACTION_W:0] HALF = 256;
  localparam logic signed [FRACTION_W:0] STEP_LOW = 192;
  localparam logic signed [FRACTION_W:0] STEP_HIGH = 320;
  localparam logic signed [FRACTION_W:0] NARROW_STEP_LOW = 128;
  localparam logic signed [FRACTION_W:0] NARROW_STEP_HIGH = 384;
  localparam int N_WIDE_STEP = 4;

  typedef logic [LANES-1:0][1:0] lane_numbers_t;

  logic [STAGES-1:0] stage_valid;
  scv_mod_e stage_modulation[STAGES];
  logic [3:0] stage_window;
  logic [POLS-1:0][LANES-1:0][FRACTION_W-1:0] rounded_q, rounded_jump_q, rounded_prefix_q;
  logic [POLS-1:0][LANES-1:0] rounded_valid_q, rounded_clean_q;
  logic [POLS-1:0][FRACTION_W-1:0] previous_fraction;
  logic [POLS-1:0] previous_valid, previous_clean;
  logic [POLS-1:0][LANES-1:0][1:0] jump, jump_q;
  logic [POLS-1:0][LANES-1:0] wide_step, wide_q, wide_prefix_q;
  lane_numbers_t prefix[POLS];
  logic [POLS-1:0][LANES-1:0][1:0] prefix_q;
  logic [1:0] reference_mask;
  logic [POLS-1:0][1:0] carry;

  // Stage valid and mode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_window <= in_window;
    stage_modulation[0] <= in_modulation;
    for (int s = 1; s < STAGES; s++) begin
      stage_modulation[s] <= stage_modulation[s-1];
    end
  end

  // Rounding to 8 bits of a period (QPSK) or 9 bits (BPSK)
  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        if (in_modulation == MOD_BPSK) begin
          rounded_q[p][i] <= FRACTION_W'((estimate[p][i] + ESTIMATE_W'(8)) >> 4);
        end else begin
          rounded_q[p][i] <= {8'((estimate[p][i] + ESTIMATE_W'(16)) >> 5), 1'b0};
        end
      end
    end
    rounded_valid_q <= estimate_valid;
    rounded_clean_q <= estimate_valid & estimate_clean;
  end

  // Jump numbers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_fraction <= '0;
      previous_valid <= '0;
      previous_clean <= '0;
    end else if (stage_valid[0]) begin
      for (int p = 0; p < POLS; p++) begin
        previous_fraction[p] <= rounded_q[p][LANES-1];
        previous_valid[p] <= rounded_valid_q[p][LANES-1];
        previous_clean[p] <= rounded_clean_q[p][LANES-1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        logic signed [FRACTION_W:0] step;
        logic both_valid;
        logic both_clean;
        if (i == 0) begin
          step = $signed({1'b0, rounded_q[p][i]}) - $signed({1'b0, previous_fraction[p]});
          both_valid = rounded_valid_q[p][i] && previous_valid[p];
          both_clean = rounded_clean_q[p][i] && previous_clean[p];
        end else begin
          step = $signed({1'b0, rounded_q[p][i]}) - $signed({1'b0, rounded_q[p][i-1]});
          both_valid = rounded_valid_q[p][i] && rounded_valid_q[p][i-1];
          both_clean = rounded_clean_q[p][i] && rounded_clean_q[p][i-1];
        end
        if (!both_valid) jump[p][i] = 2'd0;
        else if (step >= HALF) jump[p][i] = 2'd3;
        else if (step <= -HALF) jump[p][i] = 2'd1;
        else jump[p][i] = 2'd0;

        // A step of 3/8 of a period or more on the shorter arc from N = 4 on. Below, where the
        // estimate slips more often, a quarter period is kept.
        if (stage_window >= 4'(N_WIDE_STEP)) begin
          wide_step[p][i] = both_clean && step >= -STEP_HIGH && step <= STEP_HIGH
              && (step >= STEP_LOW || step <= -STEP_LOW);
        end else begin
          wide_step[p][i] = both_clean && step >= -NARROW_STEP_HIGH && step <= NARROW_STEP_HIGH
              && (step >= NARROW_STEP_LOW || step <= -NARROW_STEP_LOW);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    jump_q <= jump;
    wide_q <= wide_step;
    rounded_jump_q <= rounded_q;
  end

  // Prefix sums modulo 4 in log-depth steps
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      lane_numbers_t level;
      lane_numbers_t next;
      level = jump_q[p];
      for (int s = 0; s < STEPS; s++) begin
        next = level;
        for (int i = 1 << s; i < LANES; i++) begin
          next[i] = level[i] + level[i-(1<<s)];
        end
        level = next;
      end
      prefix[p] = level;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      prefix_q[p] <= prefix[p];
    end
    rounded_prefix_q <= rounded_jump_q;
    wide_prefix_q <= wide_q;
  end

  // Carry across blocks, modulo 2 for BPSK
  assign reference_mask = (stage_modulation[2] == MOD_BPSK) ? 2'b01 : 2'b11;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry <= '0;
    end else if (stage_valid[2]) begin
      for (int p = 0; p < POLS; p++) begin
        carry[p] <= (carry[p] + prefix_q[p][LANES-1]) & reference_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        reference[p][i] <= (carry[p] + prefix_q[p][i]) & reference_mask;
      end
    end
    fraction <= rounded_prefix_q;
    doubt <= wide_prefix_q;
  end

endmodule
