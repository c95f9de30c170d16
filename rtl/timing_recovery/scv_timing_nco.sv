// Symbol NCO: picks the symbol count of each valid block and places its symbol points in every lane.
// The count and position update is the only single-cycle recursion, and lane positions pos + i * step
// follow in two pipelined stages (lane multiply, then add). The lane multiply splits i into 8a + b,
// so that the products a * 8 * step and b * step are registered a stage early, from the step that
// the block stage would have held, and each lane then adds one pair.
module scv_timing_nco
  import scv_timing_pkg::*;
#(
    parameter  int ADC_PAR = 128,
    localparam int NOMINAL = ADC_PAR / 2,
    localparam int LANES   = NOMINAL + 1,
    localparam int NUM_W   = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic signed [STEP_W-1:0] step,
    output logic point_valid,
    output logic [NUM_W-1:0] point_count,
    output logic [LANES-1:0][POINT_W-1:0] symbol_point,
    output logic [LANES-1:0][POINT_W-1:0] half_point
);

  localparam logic signed [POS_W-1:0] ONE = POS_W'(1) <<< POS_FRAC;
  localparam logic signed [POS_W-1:0] TWO = POS_W'(2) <<< POS_FRAC;
  localparam int NOMINAL_SHIFT = $clog2(NOMINAL);

  logic signed [STEP_W-1:0] step_nco;
  logic signed [POS_W-1:0] step_wide;
  logic signed [POS_W-1:0] nominal_step;
  logic signed [POS_W-1:0] offset_short;
  logic signed [POS_W-1:0] offset_nominal;
  logic signed [POS_W-1:0] offset_long;
  logic signed [POS_W-1:0] pos;
  logic signed [POS_W-1:0] candidate_short;
  logic signed [POS_W-1:0] candidate_nominal;
  logic signed [POS_W-1:0] candidate_long;
  logic signed [POS_W-1:0] pos_next;
  logic [NUM_W-1:0] count;

  logic valid_1;
  logic [NUM_W-1:0] count_1;
  logic signed [POS_W-1:0] pos_1;
  logic signed [STEP_W-1:0] step_1;

  localparam int LOW_LANES = 8;
  localparam int HIGH_LANES = (LANES + LOW_LANES - 1) / LOW_LANES;

  logic signed [POS_W-1:0] step_low_1[LOW_LANES];
  logic signed [POS_W-1:0] step_high_1[HIGH_LANES];

  logic valid_2;
  logic [NUM_W-1:0] count_2;
  logic signed [POS_W-1:0] symbol_base_2;
  logic signed [POS_W-1:0] half_base_2;
  logic signed [POS_W-1:0] lane_delta_2[LANES];

  // Step and block offsets, one cycle behind the loop
  assign step_wide = POS_W'(step);
  assign nominal_step = step_wide <<< NOMINAL_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_nco <= '0;
      offset_short <= -TWO;
      offset_nominal <= '0;
      offset_long <= TWO;
    end else begin
      step_nco <= step;
      offset_short <= nominal_step - step_wide - TWO;
      offset_nominal <= nominal_step;
      offset_long <= nominal_step + step_wide + TWO;
    end
  end

  // Symbol count and next position
  assign candidate_short = pos + offset_short;
  assign candidate_nominal = pos + offset_nominal;
  assign candidate_long = pos + offset_long;

  always_comb begin
    if (!candidate_short[POS_W-1]) begin
      count = NUM_W'(NOMINAL - 1);
      pos_next = candidate_short;
    end else if (!candidate_nominal[POS_W-1]) begin
      count = NUM_W'(NOMINAL);
      pos_next = candidate_nominal;
    end else begin
      count = NUM_W'(NOMINAL + 1);
      pos_next = candidate_long;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos <= '0;
    end else if (in_valid) begin
      pos <= pos_next;
    end
  end

  // Block stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    count_1 <= count;
    pos_1   <= pos;
    step_1  <= step_nco;
  end

  // Partial lane products of the step that step_1 takes
  always_ff @(posedge clk) begin
    for (int low = 0; low < LOW_LANES; low++) begin
      step_low_1[low] <= POS_W'(low) * POS_W'(step_nco);
    end
    for (int high = 0; high < HIGH_LANES; high++) begin
      step_high_1[high] <= POS_W'(high * LOW_LANES) * POS_W'(step_nco);
    end
  end

  // Lane multiply
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    count_2 <= count_1;
    symbol_base_2 <= pos_1;
    half_base_2 <= pos_1 + POS_W'(step_1 >>> 1) + ONE;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_delta_2[lane] <= step_high_1[lane/LOW_LANES] + step_low_1[lane%LOW_LANES];
    end
  end

  // Lane positions, offset and fraction bits only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      point_valid <= 1'b0;
    end else begin
      point_valid <= valid_2;
    end
  end

  always_ff @(posedge clk) begin
    // Full-width sums, of which only the offset and fraction bits are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [POS_W-1:0] symbol_pos;
    logic signed [POS_W-1:0] half_pos;
    /* verilator lint_on UNUSEDSIGNAL */
    point_count <= count_2;
    for (int lane = 0; lane < LANES; lane++) begin
      symbol_pos = symbol_base_2 + lane_delta_2[lane];
      half_pos   = half_base_2 + lane_delta_2[lane];
      symbol_point[lane] <= symbol_pos[POS_FRAC+1-:POINT_W];
      half_point[lane]   <= half_pos[POS_FRAC+1-:POINT_W];
    end
  end

endmodule
