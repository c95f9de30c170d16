// Integer and quarter-sample lane delay. Each lane keeps the last HISTORY samples of earlier
// valid blocks, so a delay reaches across the block boundary in both builds. A four-tap cubic
// Lagrange interpolator with coefficients in 1/128 forms the quarter-sample delays, and the
// output stays in those units so the rounding can be merged with the DC subtraction.
module scv_ingest_deskew
  import scv_pkg::*;
#(
    parameter  int ADC_PAR = 128,
    localparam int SUM_W   = 16
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][ADC_W-1:0] in_data,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] in_sat,
    input logic [ADC_LANES-1:0][3:0] skew_int,
    input logic [ADC_LANES-1:0][1:0] skew_frac,
    output logic out_valid,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0][SUM_W-1:0] out_sum,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat
);

  // Oldest tap is 15 + 1 + 2 samples before the newest output sample
  localparam int HISTORY = 18;
  localparam int EXTENDED = HISTORY + ADC_PAR;
  localparam int WINDOW = ADC_PAR + 3;

  localparam logic [1:0] FRAC_ZERO = 2'd0;
  localparam logic [1:0] FRAC_QUARTER = 2'd1;
  localparam logic [1:0] FRAC_HALF = 2'd2;

  // Input register
  logic valid_in_q;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][ADC_W-1:0] data_in_q;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] sat_in_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_in_q <= 1'b0;
    end else begin
      valid_in_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    data_in_q <= in_data;
    sat_in_q  <= in_sat;
  end

  // History and current block, oldest first
  logic [ADC_LANES-1:0][HISTORY-1:0][ADC_W-1:0] history_data;
  logic [ADC_LANES-1:0][HISTORY-1:0] history_sat;
  logic [ADC_LANES-1:0][EXTENDED-1:0][ADC_W-1:0] extended_data;
  logic [ADC_LANES-1:0][EXTENDED-1:0] extended_sat;

  always_comb begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      extended_data[lane] = {data_in_q[lane], history_data[lane]};
      extended_sat[lane]  = {sat_in_q[lane], history_sat[lane]};
    end
  end

  // History is control state because it shapes the first block after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_data <= '0;
      history_sat  <= '0;
    end else if (valid_in_q) begin
      for (int lane = 0; lane < ADC_LANES; lane++) begin
        history_data[lane] <= extended_data[lane][EXTENDED-1-:HISTORY];
        history_sat[lane]  <= extended_sat[lane][EXTENDED-1-:HISTORY];
      end
    end
  end

  // Integer delay
  logic valid_window_q;
  logic [ADC_LANES-1:0][WINDOW-1:0][ADC_W-1:0] window_data;
  logic [ADC_LANES-1:0][WINDOW-1:0] window_sat;
  logic [ADC_LANES-1:0][1:0] window_frac;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_window_q <= 1'b0;
    end else begin
      valid_window_q <= valid_in_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int index = 0; index < WINDOW; index++) begin
        window_data[lane][index] <= extended_data[lane][index+15-int'(skew_int[lane])];
        window_sat[lane][index]  <= extended_sat[lane][index+15-int'(skew_int[lane])];
      end
    end
    window_frac <= skew_frac;
  end

  // Quarter-sample interpolator
  logic valid_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_sum_q <= 1'b0;
    end else begin
      valid_sum_q <= valid_window_q;
    end
  end

  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_lane
    for (genvar sample = 0; sample < ADC_PAR; sample ++) begin : g_sample
      logic signed [ADC_W-1:0] tap0;
      logic signed [ADC_W-1:0] tap1;
      logic signed [ADC_W-1:0] tap2;
      logic signed [ADC_W-1:0] tap3;
      logic signed [SUM_W-1:0] quarter;
      logic signed [SUM_W-1:0] half;
      logic signed [SUM_W-1:0] three_quarter;
      logic signed [SUM_W-1:0] whole;

      assign tap0 = window_data[lane][sample];
      assign tap1 = window_data[lane][sample+1];
      assign tap2 = window_data[lane][sample+2];
      assign tap3 = window_data[lane][sample+3];

      assign quarter = -SUM_W'(5) * tap0 + SUM_W'(35) * tap1 + SUM_W'(105) * tap2 - SUM_W'(7) * tap3;
      assign half = -SUM_W'(8) * tap0 + SUM_W'(72) * tap1 + SUM_W'(72) * tap2 - SUM_W'(8) * tap3;
      assign three_quarter =
          -SUM_W'(7) * tap0 + SUM_W'(105) * tap1 + SUM_W'(35) * tap2 - SUM_W'(5) * tap3;
      assign whole = SUM_W'(128) * tap2;

      always_ff @(posedge clk) begin
        case (window_frac[lane])
          FRAC_ZERO: begin
            out_sum[lane][sample] <= whole;
            out_sat[lane][sample] <= window_sat[lane][sample+2];
          end
          FRAC_QUARTER: begin
            out_sum[lane][sample] <= quarter;
            out_sat[lane][sample] <= window_sat[lane][sample+1] | window_sat[lane][sample+2];
          end
          FRAC_HALF: begin
            out_sum[lane][sample] <= half;
            out_sat[lane][sample] <= window_sat[lane][sample+1] | window_sat[lane][sample+2];
          end
          default: begin
            out_sum[lane][sample] <= three_quarter;
            out_sat[lane][sample] <= window_sat[lane][sample+1] | window_sat[lane][sample+2];
          end
        endcase
      end
    end
  end

  assign out_valid = valid_sum_q;

endmodule
