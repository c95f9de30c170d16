// DC removal per lane. The interpolator sum is rounded to quarter codes and the applied DC
// estimate subtracted in one add. Each lane's estimate integrates the block sum of its own
// corrected output, so the loop settles on zero mean with a time constant of 2**DC_SHIFT
// valid blocks, and it freezes while hold is asserted.
module scv_ingest_dc
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 128,
    parameter int SUM_W = 16,
    localparam int Y_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic in_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][SUM_W-1:0] in_sum,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] in_sat,
    output logic out_valid,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0][Y_W-1:0] out_data,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat
);

  // The input carries 5 fraction bits more than a quarter code
  localparam int IN_FRAC = 5;
  localparam int DC_W = 12;
  localparam int DC_SHIFT = 7;
  localparam int DC_FRAC = $clog2(ADC_PAR) + DC_SHIFT;
  localparam int ACC_W = DC_W + DC_FRAC;
  localparam int TREE_LEVELS = 7;
  localparam int BLOCK_SUM_W = Y_W + TREE_LEVELS;
  localparam int WIDE_W = SUM_W + 3;

  logic [ADC_LANES-1:0][DC_W-1:0] dc_applied;

  // Round and subtract
  logic valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        logic signed [WIDE_W-1:0] corrected;
        corrected = WIDE_W'($signed(in_sum[lane][sample])) + WIDE_W'(1 << (IN_FRAC - 1)) -
            (WIDE_W'($signed(dc_applied[lane])) <<< IN_FRAC);
        out_data[lane][sample] <= Y_W'(corrected >>> IN_FRAC);
      end
    end
    out_sat <= in_sat;
  end

  assign out_valid = valid_q;

  // DC estimate per lane
  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_lane
    logic sum_valid;
    logic signed [BLOCK_SUM_W-1:0] block_sum;
    logic signed [ACC_W-1:0] dc_acc;

    scv_sum_tree #(
        .SIGNED(1'b1),
        .N(ADC_PAR),
        .W(Y_W),
        .LEVELS(TREE_LEVELS),
        .LEVELS_PER_STAGE(2)
    ) u_sum (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(valid_q),
        .in_data(out_data[lane]),
        .out_valid(sum_valid),
        .out_sum(block_sum)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dc_acc <= '0;
      end else if (sum_valid && !hold) begin
        dc_acc <= dc_acc + ACC_W'(block_sum);
      end
    end

    // Applied estimate is registered to keep the subtraction stage to one add
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dc_applied[lane] <= '0;
      end else begin
        dc_applied[lane] <= DC_W'((dc_acc + ACC_W'(1 << (DC_FRAC - 1))) >>> DC_FRAC);
      end
    end
  end

endmodule
